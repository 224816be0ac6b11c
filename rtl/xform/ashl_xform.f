rtl/common/ashl_pkg.sv
rtl/common/ashl_score_if.sv
rtl/common/ashl_xform_out_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/xform/ashl_xform_pkg.sv
rtl/xform/ashl_xform_mac.sv
rtl/xform/ashl_xform_lane.sv
rtl/xform/ashl_xform_div.sv
rtl/xform/ashl_xform_items.sv
rtl/xform/ashl_xform.sv
