rtl/common/ashl_pkg.sv
rtl/common/ashl_obj_if.sv
rtl/common/ashl_sorted_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_feat_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/feat/ashl_feat_items.sv
rtl/feat/ashl_feat_unit.sv
rtl/feat/ashl_feat.sv
syn/feat/ashl_feat_syn.sv
