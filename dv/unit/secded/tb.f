rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/sva/ashl_secded_chk.sv
dv/unit/secded/tb_secded.sv
