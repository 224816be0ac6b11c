rtl/common/ashl_pkg.sv
+incdir+dv/unit/common
rtl/common/ashl_obj_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
-f rtl/sort/ashl_sort.f
rtl/sva/ashl_sort_chk.sv
dv/unit/sort/tb_sort.sv
