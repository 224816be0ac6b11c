-f rtl/ashl_common.f
rtl/score/ashl_score_csa.sv
rtl/score/ashl_score_items.sv
rtl/score/ashl_score.sv
syn/score/ashl_score_syn.sv
