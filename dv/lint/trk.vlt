`verilator_config
// The track package defines every constant of the block; no unit uses them all
lint_off -rule UNUSEDPARAM -file "*ashl_trk_pkg.sv"
// The combination builder's shell holds the list read port alone, so the hit
// map fields of the same interface are left open there
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_hits_if.sv" -match "Signal is not driven, nor used: *"
// A shell of one unit on the load bus leaves the other unit's read-back fields open
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_load_if.sv" -match "Signal is not driven, nor used: *"
// The stub former frames a crossing by its first and last word and not by the
// word number, and its list read port is combinational, so the read strobe
// goes to its checker alone
lint_off -rule UNUSEDSIGNAL -file "*ashl_link_if.sv" -match "Signal is not used: 'word'"
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_hits_if.sv" -match "Signal is not used: 'rd_valid'"
// The model store's shell drives the soft reset alone, so the path settings on the
// same interface are left open there
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_csr_if.sv" -match "Signal is not driven, nor used: *"
// The selector frames the fit results by their sof and eof, and only its checker reads the beat number
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_fit_if.sv" -match "Signal is not used: 'beat'"
// With 57 data bits every syndrome of the pattern decoder names a bit, so its
// range compares are constant
lint_off -rule CMPCONST -file "*ashl_secded_dec.sv"
// The register block counts a released frame by its flags, marks and counts, so
// the crossing ID, bank and copy fields of the release context go unread
lint_off -rule UNUSEDSIGNAL -file "*ashl_trk_release_if.sv" -match "Bits of signal are not used: 'ctx'*"
