-f rtl/ashl_common.f
rtl/rx/ashl_crc16_64.sv
rtl/rx/ashl_rx_ebuf.sv
rtl/rx/ashl_rx_lane.sv
rtl/rx/ashl_rx_seq.sv
syn/pnr/ashl_rx_slice.sv
