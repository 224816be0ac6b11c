`verilator_config
// The shared package defines every constant of the block; no unit uses them all
lint_off -rule UNUSEDPARAM -file "*ashl_pkg.sv"
// The sort key helper takes the whole object but keys on valid and pT only
lint_off -rule UNUSEDSIGNAL -file "*ashl_pkg.sv" -match "*obj*"
