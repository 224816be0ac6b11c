-f rtl/ashl_common.f
rtl/trk/common/ashl_trk_pkg.sv
rtl/trk/common/ashl_trk_csr_if.sv
rtl/trk/common/ashl_trk_load_if.sv
rtl/trk/common/ashl_trk_items_if.sv
rtl/trk/model/ashl_trk_model_scalars.sv
rtl/trk/model/ashl_trk_model.sv
syn/trk/model/ashl_trk_model_syn.sv
