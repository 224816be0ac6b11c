-f rtl/xform/ashl_xform.f
rtl/sva/ashl_xform_chk.sv
dv/unit/xform/tb_xform.sv
