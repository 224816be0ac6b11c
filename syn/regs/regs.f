rtl/common/ashl_pkg.sv
rtl/common/ashl_axil_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_mreq_if.sv
rtl/common/ashl_rreq_if.sv
rtl/common/ashl_axil_flat.sv
rtl/regs/ashl_regs.sv
syn/regs/ashl_regs_syn.sv
