-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/match/ashl_trk_match_lane.sv
rtl/trk/match/ashl_trk_match_compress.sv
rtl/trk/match/ashl_trk_match_group.sv
syn/trk/match/ashl_trk_match_group_syn.sv
