rtl/common/ashl_pkg.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_release_if.sv
rtl/common/ashl_ram_sp.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram_256x64.sv
rtl/mon/ashl_mon_rate.sv
rtl/mon/ashl_mon_spy_ram.sv
rtl/mon/ashl_mon_spy.sv
rtl/sva/ashl_mon_rate_chk.sv
rtl/sva/ashl_mon_spy_chk.sv
dv/unit/mon/tb_mon.sv
