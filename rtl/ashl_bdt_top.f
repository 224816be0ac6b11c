rtl/common/ashl_pkg.sv
rtl/xform/ashl_xform_pkg.sv
rtl/common/ashl_axil_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_dec_if.sv
rtl/common/ashl_esum_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_mreq_if.sv
rtl/common/ashl_obj_if.sv
rtl/common/ashl_score_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_xout_if.sv
rtl/common/ashl_rreq_if.sv
rtl/common/ashl_rel_if.sv
rtl/bcast/ashl_ffile_if.sv
rtl/common/ashl_ram_sp.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/common/ashl_axil_flat.sv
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
