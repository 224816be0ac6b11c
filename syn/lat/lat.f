rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_dec_if.sv
rtl/common/ashl_rel_if.sv
rtl/lat/ashl_lat_fifo.sv
rtl/lat/ashl_lat.sv
syn/lat/ashl_lat_syn.sv
