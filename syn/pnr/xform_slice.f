-f rtl/ashl_common.f
rtl/xform/ashl_xform_pkg.sv
rtl/xform/ashl_xform_mac.sv
rtl/xform/ashl_xform_lane.sv
rtl/xform/ashl_xform_div.sv
syn/pnr/ashl_xform_slice.sv
