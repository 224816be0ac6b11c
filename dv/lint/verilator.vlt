`verilator_config
// The shared package defines every constant of the block; no unit uses them all
lint_off -rule UNUSEDPARAM -file "*ashl_pkg.sv"
// The sort key helper takes the whole object but keys on valid and pT only
lint_off -rule UNUSEDSIGNAL -file "*ashl_pkg.sv" -match "*obj*"
// Exact sums and the cascade fields of the configuration feed the cascade top only
lint_off -rule UNUSEDSIGNAL -file "*ashl_score_if.sv" -match "*exact_sum*"
lint_off -rule UNUSEDSIGNAL -file "*ashl_csr_if.sv" -match "*'cfg'[4:0]*"
// Bank and swap levels are read by the bound checkers alone
lint_off -rule UNUSEDSIGNAL -file "*ashl_bank_if.sv" -match "*active*"
lint_off -rule UNUSEDSIGNAL -file "*ashl_model_request_if.sv" -match "*swap_*"
// Slot timing on the sequencer interface is read by the playback injector alone
lint_off -rule UNUSEDSIGNAL -file "*ashl_seq_if.sv" -match "*slot_*"
lint_off -rule UNUSEDSIGNAL -file "*ashl_seq_if.sv" -match "*locked*"
// Candidate bits feed the rate counters, which the cascade build does not have
lint_off -rule UNUSEDSIGNAL -file "*ashl_release_if.sv" -match "*candidate*"
