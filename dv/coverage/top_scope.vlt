`verilator_config
// Line coverage of the top-level builds

// Count the largest units in their own unit benches only, to keep the 24
// engines and the other replicated logic out of the top-level points
coverage_off -file "*rtl/tree/*"
coverage_off -file "*rtl/bcast/*"
coverage_off -file "*rtl/feat/*"
coverage_off -file "*rtl/sort/*"
coverage_off -file "*rtl/rx/*"
coverage_off -file "*rtl/xform/*"
coverage_off -file "*rtl/common/ashl_secded_*"
coverage_off -file "*rtl/common/ashl_ram_sp.sv"
coverage_off -file "*rtl/common/ashl_item_bank.sv"
