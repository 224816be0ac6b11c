-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_hits_if.sv
rtl/trk/stub/ashl_trk_stub_list.sv
rtl/trk/stub/ashl_trk_stub.sv
syn/trk/stub/ashl_trk_stub_syn.sv
