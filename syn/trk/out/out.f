-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_csr_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/common/ashl_trk_track_if.sv
rtl/trk/common/ashl_trk_release_if.sv
rtl/lat/ashl_lat_fifo.sv
rtl/rx/ashl_crc16_64.sv
rtl/trk/out/ashl_trk_out_buf.sv
rtl/trk/out/ashl_trk_out.sv
syn/trk/out/ashl_trk_out_syn.sv
