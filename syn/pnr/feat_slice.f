rtl/common/ashl_pkg.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/feat/ashl_feat_unit.sv
syn/pnr/ashl_feat_slice.sv
