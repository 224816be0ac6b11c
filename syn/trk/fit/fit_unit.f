-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/tree/ashl_tree_ram.sv
rtl/trk/fit/ashl_trk_fit_csa.sv
rtl/trk/fit/ashl_trk_fit_unit.sv
