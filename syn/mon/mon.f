// Monitor: rate counters, spy buffer and playback injector
-f rtl/ashl_common.f
rtl/rx/ashl_crc16_64.sv
rtl/mon/ashl_mon_rate.sv
rtl/mon/ashl_mon_spy_ram.sv
rtl/mon/ashl_mon_spy.sv
rtl/mon/ashl_mon_play_lane.sv
rtl/mon/ashl_mon_play.sv
rtl/mon/ashl_mon.sv
syn/mon/ashl_mon_syn.sv
