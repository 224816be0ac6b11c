`verilator_config
// A shell holds one unit, so an interface field that the unit neither drives
// nor reads is left open. A field that the shell drives and the unit ignores
// still fails, and so does an output field that the shell does not bring out.
lint_off -rule UNUSEDSIGNAL -file "*_if.sv" -match "Signal is not driven, nor used: *"
// Every unit reads its own fields of the configuration word and of a context
lint_off -rule UNUSEDSIGNAL -file "*ashl_csr_if.sv" -match "Bits of signal are not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*_if.sv" -match "Bits of signal are not used: 'ctx'*"
// The transform slice takes a few constants of the transform package
lint_off -rule UNUSEDPARAM -file "*ashl_xform_pkg.sv"
// The load interface forms its request word for the units with item banks,
// so in the shell of any other unit that word is driven and never read
lint_off -rule UNUSEDSIGNAL -file "*ashl_load_if.sv" -match "Signal is not used: 'request'*"
