-f rtl/ashl_common.f
rtl/xform/ashl_xform_pkg.sv
rtl/bcast/ashl_feature_file_if.sv
rtl/regs/ashl_regs.sv
rtl/model/ashl_model.sv
rtl/rx/ashl_crc16_64.sv
rtl/rx/ashl_rx_ebuf.sv
rtl/rx/ashl_rx_lane.sv
rtl/rx/ashl_rx_seq.sv
rtl/rx/ashl_rx.sv
rtl/sort/ashl_sort_merge.sv
rtl/sort/ashl_sort_type.sv
rtl/sort/ashl_sort_items.sv
rtl/sort/ashl_sort.sv
rtl/feat/ashl_feat_items.sv
rtl/feat/ashl_feat_unit.sv
rtl/feat/ashl_feat.sv
rtl/bcast/ashl_bcast.sv
rtl/tree/ashl_tree_ram.sv
rtl/tree/ashl_tree_ffile.sv
rtl/tree/ashl_tree_level.sv
rtl/tree/ashl_tree_load.sv
rtl/tree/ashl_tree_window.sv
rtl/tree/ashl_tree_engine.sv
rtl/tree/ashl_tree.sv
rtl/score/ashl_score_csa.sv
rtl/score/ashl_score_items.sv
rtl/score/ashl_score_part.sv
rtl/score/ashl_score_align.sv
rtl/score/ashl_score_casc.sv
rtl/score/ashl_score.sv
rtl/xform/ashl_xform_mac.sv
rtl/xform/ashl_xform_lane.sv
rtl/xform/ashl_xform_div.sv
rtl/xform/ashl_xform_items.sv
rtl/xform/ashl_xform.sv
rtl/dec/ashl_dec.sv
rtl/lat/ashl_lat_fifo.sv
rtl/lat/ashl_lat.sv
rtl/top/ashl_casc_result.sv
rtl/mon/ashl_mon_rate.sv
rtl/mon/ashl_mon_spy_ram.sv
rtl/mon/ashl_mon_spy.sv
rtl/mon/ashl_mon_play_lane.sv
rtl/mon/ashl_mon_play.sv
rtl/mon/ashl_mon.sv
rtl/top/ashl_bdt_core.sv
rtl/top/ashl_bdt_top.sv
