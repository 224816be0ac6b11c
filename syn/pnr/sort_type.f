// One object type of the sorter, whole, as its own top
-f rtl/ashl_common.f
rtl/sort/ashl_sort_merge.sv
rtl/sort/ashl_sort_type.sv
