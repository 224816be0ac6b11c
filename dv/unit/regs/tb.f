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
rtl/common/ashl_model_window.sv
rtl/common/ashl_swap_ctl.sv
rtl/model/ashl_model.sv
rtl/common/ashl_axil_slave.sv
rtl/common/ashl_reg_counter.sv
rtl/common/ashl_reg_w1c.sv
rtl/common/ashl_reg_irq.sv
rtl/common/ashl_reg_lane_err.sv
rtl/common/ashl_reg_ctrl.sv
rtl/common/ashl_reg_model_port.sv
rtl/regs/ashl_regs.sv
rtl/sva/ashl_model_chk.sv
rtl/sva/ashl_regs_chk.sv
dv/unit/regs/tb_regs.sv
