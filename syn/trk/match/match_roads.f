-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_road_if.sv
rtl/trk/match/ashl_trk_match_compress.sv
rtl/trk/match/ashl_trk_match_roads.sv
syn/trk/match/ashl_trk_match_roads_syn.sv
