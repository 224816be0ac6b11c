--timescale 1ps/1ps
+incdir+dv/tb
dv/tb/tb_bdt_if.sv
dv/tb/tb_casc_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_casc_pkg.sv
dv/tb/tb_casc_dut.sv
dv/tb/tb_casc_top.sv
