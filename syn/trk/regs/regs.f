-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_csr_if.sv
rtl/trk/common/ashl_trk_release_if.sv
rtl/trk/regs/ashl_trk_regs_stat.sv
rtl/trk/regs/ashl_trk_regs.sv
syn/trk/regs/ashl_trk_regs_syn.sv
