// One object type of the sorter, whole, as its own top
rtl/common/ashl_pkg.sv
rtl/sort/ashl_sort_merge.sv
rtl/sort/ashl_sort_type.sv
