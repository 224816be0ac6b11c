rtl/sva/ashl_bcast_chk.sv
rtl/sva/ashl_dec_chk.sv
rtl/sva/ashl_feat_chk.sv
rtl/sva/ashl_lat_chk.sv
rtl/sva/ashl_model_chk.sv
rtl/sva/ashl_regs_chk.sv
rtl/sva/ashl_rx_chk.sv
rtl/sva/ashl_score_chk.sv
rtl/sva/ashl_sort_chk.sv
rtl/sva/ashl_tree_chk.sv
rtl/sva/ashl_xform_chk.sv
rtl/sva/ashl_mon_chk.sv
rtl/sva/ashl_mon_rate_chk.sv
rtl/sva/ashl_mon_spy_chk.sv
rtl/sva/ashl_play_chk.sv
rtl/sva/ashl_secded_chk.sv
