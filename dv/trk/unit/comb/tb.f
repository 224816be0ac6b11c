rtl/common/ashl_pkg.sv
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/common/ashl_trk_road_if.sv
rtl/trk/common/ashl_trk_slot_if.sv
+incdir+dv/trk/unit/common
rtl/trk/comb/ashl_trk_comb.sv
rtl/trk/sva/ashl_trk_comb_chk.sv
dv/trk/unit/comb/tb_comb.sv
