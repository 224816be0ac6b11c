rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_xform_out_if.sv
rtl/common/ashl_dec_if.sv
rtl/common/ashl_release_if.sv
rtl/dec/ashl_dec.sv
rtl/lat/ashl_lat_fifo.sv
rtl/lat/ashl_lat.sv
rtl/sva/ashl_dec_chk.sv
rtl/sva/ashl_lat_chk.sv
dv/unit/lat/tb_lat.sv
