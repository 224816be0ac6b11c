[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top ashl_mon_spy_formal fakeram7_128x64.sv fakeram_256x64.sv ashl_pkg.sv ashl_reg_request_if.sv ashl_feat_if.sv ashl_release_if.sv ashl_ram_sp.sv ashl_mon_spy_ram.sv ashl_mon_spy.sv ashl_mon_spy_formal.sv
prep -top ashl_mon_spy_formal

[files]
rtl/common/ashl_pkg.sv
rtl/common/ashl_reg_request_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_release_if.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram_256x64.sv
rtl/common/ashl_ram_sp.sv
rtl/mon/ashl_mon_spy_ram.sv
rtl/mon/ashl_mon_spy.sv
dv/formal/ashl_mon_spy_formal.sv
