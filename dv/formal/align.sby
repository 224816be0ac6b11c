[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top ashl_score_align_formal ashl_pkg.sv ashl_score_align.sv ashl_score_align_formal.sv
prep -top ashl_score_align_formal

[files]
rtl/common/ashl_pkg.sv
rtl/score/ashl_score_align.sv
dv/formal/ashl_score_align_formal.sv
