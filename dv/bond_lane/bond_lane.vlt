`verilator_config

// The lanes alone leave most shared constants unused
lint_off -rule UNUSEDPARAM -file "*hv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*hv_bond_pkg.sv"
