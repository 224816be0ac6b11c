[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top ashl_rx_ebuf_formal ashl_pkg.sv ashl_crc16_64.sv ashl_rx_seq.sv ashl_rx_lane.sv ashl_rx_ebuf.sv ashl_rx_ebuf_formal.sv
prep -top ashl_rx_ebuf_formal

[files]
rtl/common/ashl_pkg.sv
rtl/rx/ashl_crc16_64.sv
rtl/rx/ashl_rx_seq.sv
rtl/rx/ashl_rx_lane.sv
rtl/rx/ashl_rx_ebuf.sv
dv/formal/ashl_rx_ebuf_formal.sv
