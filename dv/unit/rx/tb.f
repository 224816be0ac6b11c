rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_rx_event_if.sv
rtl/common/ashl_bank_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_link_if.sv
rtl/rx/ashl_crc16_64.sv
rtl/rx/ashl_rx_ebuf.sv
rtl/rx/ashl_rx_lane.sv
rtl/rx/ashl_rx_seq.sv
rtl/rx/ashl_rx.sv
rtl/sva/ashl_rx_chk.sv
dv/unit/rx/tb_rx.sv
