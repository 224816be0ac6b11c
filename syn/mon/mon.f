// Monitor: rate counters, spy buffer and playback injector
rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_rel_if.sv
rtl/common/ashl_rreq_if.sv
rtl/common/ashl_ram_sp.sv
rtl/rx/ashl_crc16_64.sv
rtl/mon/ashl_mon_rate.sv
rtl/mon/ashl_mon_spy_ram.sv
rtl/mon/ashl_mon_spy.sv
rtl/mon/ashl_mon_play_lane.sv
rtl/mon/ashl_mon_play.sv
rtl/mon/ashl_mon.sv
syn/mon/ashl_mon_syn.sv
