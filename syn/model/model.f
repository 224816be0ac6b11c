-f rtl/ashl_common.f
rtl/model/ashl_model.sv
syn/model/ashl_model_syn.sv
