// One tree engine, timed alone
-f rtl/ashl_common.f
rtl/tree/ashl_tree_ram.sv
rtl/tree/ashl_tree_ffile.sv
rtl/tree/ashl_tree_level.sv
rtl/tree/ashl_tree_load.sv
rtl/tree/ashl_tree_window.sv
rtl/tree/ashl_tree_engine.sv
