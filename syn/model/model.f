rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_mreq_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/model/ashl_model.sv
syn/model/ashl_model_syn.sv
