--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/trk/tb
dv/trk/tb/tb_trk_if.sv
dv/trk/tb/tb_trk_pkg.sv
dv/trk/tb/tb_trk_top.sv
