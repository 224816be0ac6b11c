-f rtl/ashl_common.f
rtl/bcast/ashl_feature_file_if.sv
rtl/bcast/ashl_bcast.sv
syn/pnr/ashl_bcast_slice.sv
