-f rtl/ashl_common.f
rtl/sort/ashl_sort_merge.sv
rtl/sort/ashl_sort_type.sv
rtl/sort/ashl_sort_items.sv
rtl/sort/ashl_sort.sv
syn/sort/ashl_sort_syn.sv
