rtl/common/ashl_pkg.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_engine_sum_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_ram_sp.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram_256x64.sv
rtl/bcast/ashl_feature_file_if.sv
rtl/bcast/ashl_bcast.sv
rtl/tree/ashl_tree_ram.sv
rtl/tree/ashl_tree_ffile.sv
rtl/tree/ashl_tree_level.sv
rtl/tree/ashl_tree_load.sv
rtl/tree/ashl_tree_window.sv
rtl/tree/ashl_tree_engine.sv
rtl/tree/ashl_tree.sv
rtl/sva/ashl_bcast_chk.sv
rtl/sva/ashl_tree_chk.sv
dv/unit/tree/tb_tree.sv
