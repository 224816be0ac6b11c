-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_road_if.sv
rtl/trk/match/ashl_trk_match_lane.sv
rtl/trk/match/ashl_trk_match_compress.sv
rtl/trk/match/ashl_trk_match_group.sv
rtl/trk/match/ashl_trk_match_roads.sv
rtl/trk/match/ashl_trk_match.sv
syn/trk/match/ashl_trk_match_syn.sv
