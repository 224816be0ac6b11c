rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_xout_if.sv
rtl/common/ashl_dec_if.sv
rtl/dec/ashl_dec.sv
syn/dec/ashl_dec_syn.sv
