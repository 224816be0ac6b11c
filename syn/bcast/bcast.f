-f rtl/ashl_common.f
rtl/bcast/ashl_ffile_if.sv
rtl/bcast/ashl_bcast.sv
syn/bcast/ashl_bcast_syn.sv
