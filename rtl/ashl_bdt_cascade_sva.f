-f rtl/ashl_bdt_sva.f
rtl/sva/ashl_casc_chk.sv
