rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_axil_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_model_request_if.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/model/ashl_model.sv
rtl/regs/ashl_regs.sv
rtl/sva/ashl_model_chk.sv
rtl/sva/ashl_regs_chk.sv
dv/unit/regs/tb_regs.sv
