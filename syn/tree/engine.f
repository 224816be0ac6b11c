// One tree engine, timed alone
rtl/common/ashl_pkg.sv
rtl/common/ashl_ram_sp.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/tree/ashl_tree_ram.sv
rtl/tree/ashl_tree_ffile.sv
rtl/tree/ashl_tree_level.sv
rtl/tree/ashl_tree_load.sv
rtl/tree/ashl_tree_window.sv
rtl/tree/ashl_tree_engine.sv
