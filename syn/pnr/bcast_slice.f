rtl/common/ashl_pkg.sv
rtl/common/ashl_feat_if.sv
rtl/bcast/ashl_ffile_if.sv
rtl/bcast/ashl_bcast.sv
syn/pnr/ashl_bcast_slice.sv
