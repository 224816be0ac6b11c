`verilator_config
// The shared package defines every constant of the block; no unit uses them all
lint_off -rule UNUSEDPARAM -file "*/rtl/common/ashl_pkg.sv"
