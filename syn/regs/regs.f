-f rtl/ashl_common.f
rtl/regs/ashl_regs.sv
syn/regs/ashl_regs_syn.sv
