-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_road_if.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/common/ashl_trk_slot_if.sv
rtl/trk/comb/ashl_trk_comb.sv
syn/trk/comb/ashl_trk_comb_syn.sv
