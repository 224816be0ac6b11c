-f rtl/ashl_common.f
rtl/feat/ashl_feat_items.sv
rtl/feat/ashl_feat_unit.sv
rtl/feat/ashl_feat.sv
syn/feat/ashl_feat_syn.sv
