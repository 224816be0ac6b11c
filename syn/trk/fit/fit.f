-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_slot_if.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_fit_if.sv
rtl/tree/ashl_tree_ram.sv
rtl/trk/fit/ashl_trk_fit_csa.sv
rtl/trk/fit/ashl_trk_fit_unit.sv
rtl/trk/fit/ashl_trk_fit.sv
syn/trk/fit/ashl_trk_fit_syn.sv
