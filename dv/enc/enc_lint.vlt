`verilator_config

// The encoder alone leaves most shared constants unused
lint_off -rule UNUSEDPARAM -file "*hv_pkg.sv"
