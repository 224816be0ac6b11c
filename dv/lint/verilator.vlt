`verilator_config
// The shared package defines every constant of the block; no unit uses them all
lint_off -rule UNUSEDPARAM -file "*ashl_pkg.sv"
// The sort key helper takes the whole object but keys on valid and pT only
lint_off -rule UNUSEDSIGNAL -file "*ashl_pkg.sv" -match "*obj*"
// Exact sums and the cascade fields of the configuration feed the cascade top only
lint_off -rule UNUSEDSIGNAL -file "*ashl_score_if.sv" -match "*xsum*"
lint_off -rule UNUSEDSIGNAL -file "*ashl_csr_if.sv" -match "*'cfg'[4:0]*"
// Bank and swap levels are read by the bound checkers alone
lint_off -rule UNUSEDSIGNAL -file "*ashl_bank_if.sv" -match "*active*"
lint_off -rule UNUSEDSIGNAL -file "*ashl_mreq_if.sv" -match "*swap_*"
