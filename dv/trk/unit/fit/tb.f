rtl/common/ashl_pkg.sv
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_slot_if.sv
rtl/trk/common/ashl_trk_fit_if.sv
+incdir+dv/trk/unit/common
rtl/common/ashl_ram_sp.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/tree/ashl_tree_ram.sv
dv/macros/fakeram7_64x256.sv
rtl/trk/fit/ashl_trk_fit_csa.sv
rtl/trk/fit/ashl_trk_fit_unit.sv
rtl/trk/fit/ashl_trk_fit.sv
rtl/sva/ashl_secded_chk.sv
rtl/trk/sva/ashl_trk_fit_unit_chk.sv
rtl/trk/sva/ashl_trk_fit_chk.sv
dv/trk/unit/fit/tb_fit.sv
