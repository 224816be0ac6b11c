-f rtl/ashl_common.f
rtl/dec/ashl_dec.sv
syn/dec/ashl_dec_syn.sv
