-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_fit_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_track_if.sv
rtl/trk/sel/ashl_trk_sel.sv
syn/trk/sel/ashl_trk_sel_syn.sv
