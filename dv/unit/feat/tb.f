rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_obj_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
-f rtl/feat/ashl_feat.f
rtl/sva/ashl_feat_chk.sv
dv/unit/feat/tb_feat.sv
