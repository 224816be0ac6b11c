// Ashland-BDT track trigger top
-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_csr_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/common/ashl_trk_road_if.sv
rtl/trk/common/ashl_trk_slot_if.sv
rtl/trk/common/ashl_trk_fit_if.sv
rtl/trk/common/ashl_trk_track_if.sv
rtl/trk/common/ashl_trk_release_if.sv
rtl/rx/ashl_crc16_64.sv
rtl/rx/ashl_rx_ebuf.sv
rtl/rx/ashl_rx_lane.sv
rtl/rx/ashl_rx_seq.sv
rtl/rx/ashl_rx.sv
rtl/lat/ashl_lat_fifo.sv
rtl/tree/ashl_tree_ram.sv
rtl/trk/regs/ashl_trk_regs_stat.sv
rtl/trk/regs/ashl_trk_regs.sv
rtl/trk/model/ashl_trk_model_scalars.sv
rtl/trk/model/ashl_trk_model.sv
rtl/trk/stub/ashl_trk_stub_list.sv
rtl/trk/stub/ashl_trk_stub.sv
rtl/trk/match/ashl_trk_match_lane.sv
rtl/trk/match/ashl_trk_match_compress.sv
rtl/trk/match/ashl_trk_match_group.sv
rtl/trk/match/ashl_trk_match_roads.sv
rtl/trk/match/ashl_trk_match.sv
rtl/trk/comb/ashl_trk_comb.sv
rtl/trk/fit/ashl_trk_fit_csa.sv
rtl/trk/fit/ashl_trk_fit_unit.sv
rtl/trk/fit/ashl_trk_fit.sv
rtl/trk/sel/ashl_trk_sel.sv
rtl/trk/out/ashl_trk_out_buf.sv
rtl/trk/out/ashl_trk_out.sv
rtl/trk/top/ashl_trk_core.sv
rtl/trk/top/ashl_trk_top.sv
