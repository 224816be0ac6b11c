`verilator_config

// Left to itself, the build inlines every engine netlist into the bench. Kept
// as a module, its C++ is written once for all engines.
no_inline -module "ashl_tree_engine_netlist"
