-f rtl/ashl_common.f
rtl/feat/ashl_feat_unit.sv
syn/pnr/ashl_feat_slice.sv
