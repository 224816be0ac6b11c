-f rtl/ashl_common.f
rtl/lat/ashl_lat_fifo.sv
rtl/lat/ashl_lat.sv
syn/lat/ashl_lat_syn.sv
