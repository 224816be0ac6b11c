rtl/common/ashl_pkg.sv
rtl/common/ashl_esum_if.sv
rtl/common/ashl_load_if.sv
rtl/common/ashl_score_if.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
rtl/common/ashl_item_bank.sv
rtl/score/ashl_score_csa.sv
rtl/score/ashl_score_items.sv
rtl/score/ashl_score.sv
syn/score/ashl_score_syn.sv
