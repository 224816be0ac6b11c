rtl/common/ashl_pkg.sv
rtl/common/ashl_obj_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/sort/ashl_sort_merge.sv
rtl/sort/ashl_sort_type.sv
rtl/sort/ashl_sort_items.sv
rtl/sort/ashl_sort.sv
syn/sort/ashl_sort_syn.sv
