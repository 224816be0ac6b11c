rtl/common/ashl_pkg.sv
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_road_if.sv
+incdir+dv/trk/unit/common
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/trk/match/ashl_trk_match_lane.sv
rtl/trk/match/ashl_trk_match_compress.sv
rtl/trk/match/ashl_trk_match_group.sv
rtl/trk/match/ashl_trk_match_roads.sv
rtl/trk/match/ashl_trk_match.sv
rtl/sva/ashl_secded_chk.sv
rtl/trk/sva/ashl_trk_match_chk.sv
dv/trk/unit/match/tb_match.sv
