[tasks]
standalone
cascade

[options]
mode prove

[engines]
abc pdr

[script]
standalone: read_slang --top ashl_model_formal -G CASCADE=0 ashl_pkg.sv ashl_csr_if.sv ashl_model_request_if.sv ashl_bank_if.sv ashl_load_if.sv ashl_secded_enc.sv ashl_model_window.sv ashl_swap_ctl.sv ashl_model.sv ashl_model_formal.sv
cascade: read_slang --top ashl_model_formal -G CASCADE=1 ashl_pkg.sv ashl_csr_if.sv ashl_model_request_if.sv ashl_bank_if.sv ashl_load_if.sv ashl_secded_enc.sv ashl_model_window.sv ashl_swap_ctl.sv ashl_model.sv ashl_model_formal.sv
prep -top ashl_model_formal

[files]
rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_model_request_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_model_window.sv
rtl/common/ashl_swap_ctl.sv
rtl/model/ashl_model.sv
dv/formal/ashl_model_formal.sv
