[tasks]
standalone
cascade

[options]
mode prove

[engines]
abc pdr

[script]
standalone: read_slang --top ashl_regs_formal -G CASCADE=0 ashl_pkg.sv ashl_axil_if.sv ashl_csr_if.sv ashl_model_request_if.sv ashl_reg_request_if.sv ashl_axil_slave.sv ashl_reg_counter.sv ashl_reg_w1c.sv ashl_reg_irq.sv ashl_reg_lane_err.sv ashl_reg_ctrl.sv ashl_reg_model_port.sv ashl_regs.sv ashl_regs_formal.sv
cascade: read_slang --top ashl_regs_formal -G CASCADE=1 ashl_pkg.sv ashl_axil_if.sv ashl_csr_if.sv ashl_model_request_if.sv ashl_reg_request_if.sv ashl_axil_slave.sv ashl_reg_counter.sv ashl_reg_w1c.sv ashl_reg_irq.sv ashl_reg_lane_err.sv ashl_reg_ctrl.sv ashl_reg_model_port.sv ashl_regs.sv ashl_regs_formal.sv
prep -top ashl_regs_formal
flatten
# Read data of local registers is left free, which keeps the counters out of the proof
cutpoint w:u_regs.rd_data

[files]
rtl/common/ashl_pkg.sv
rtl/common/ashl_axil_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_model_request_if.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_axil_slave.sv
rtl/common/ashl_reg_counter.sv
rtl/common/ashl_reg_w1c.sv
rtl/common/ashl_reg_irq.sv
rtl/common/ashl_reg_lane_err.sv
rtl/common/ashl_reg_ctrl.sv
rtl/common/ashl_reg_model_port.sv
rtl/regs/ashl_regs.sv
dv/formal/ashl_regs_formal.sv
