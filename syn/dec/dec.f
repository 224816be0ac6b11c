-f syn/common.f
rtl/dec/ashl_dec.sv
syn/dec/ashl_dec_syn.sv
