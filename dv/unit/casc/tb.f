rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_axil_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_model_request_if.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_score_if.sv
rtl/common/ashl_axil_slave.sv
rtl/common/ashl_reg_counter.sv
rtl/common/ashl_reg_w1c.sv
rtl/common/ashl_reg_irq.sv
rtl/common/ashl_reg_lane_err.sv
rtl/common/ashl_reg_ctrl.sv
rtl/common/ashl_reg_model_port.sv
rtl/regs/ashl_regs.sv
rtl/score/ashl_score_part.sv
rtl/score/ashl_score_align.sv
rtl/score/ashl_score_casc.sv
rtl/sva/ashl_regs_chk.sv
rtl/sva/ashl_casc_chk.sv
dv/unit/casc/tb_casc_regs.sv
dv/unit/casc/tb_casc.sv
