-f rtl/ashl_bdt_top.f
rtl/top/ashl_bdt_cascade_top.sv
