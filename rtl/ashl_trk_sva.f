rtl/trk/sva/ashl_trk_beat_chk.sv
rtl/trk/sva/ashl_trk_comb_chk.sv
rtl/trk/sva/ashl_trk_fit_chk.sv
rtl/trk/sva/ashl_trk_fit_unit_chk.sv
rtl/trk/sva/ashl_trk_match_chk.sv
rtl/trk/sva/ashl_trk_model_chk.sv
rtl/trk/sva/ashl_trk_out_buf_chk.sv
rtl/trk/sva/ashl_trk_out_chk.sv
rtl/trk/sva/ashl_trk_regs_chk.sv
rtl/trk/sva/ashl_trk_sel_chk.sv
rtl/trk/sva/ashl_trk_stub_chk.sv
