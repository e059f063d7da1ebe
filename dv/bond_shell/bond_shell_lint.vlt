`verilator_config

// The shell units alone leave most shared constants unused
lint_off -rule UNUSEDPARAM -file "*hv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*hv_bond_pkg.sv"
