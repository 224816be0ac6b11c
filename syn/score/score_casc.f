-f rtl/ashl_common.f
rtl/score/ashl_score_csa.sv
rtl/score/ashl_score_items.sv
rtl/score/ashl_score_part.sv
rtl/score/ashl_score_align.sv
rtl/score/ashl_score_casc.sv
rtl/score/ashl_score.sv
syn/score/ashl_score_casc_syn.sv
