`verilator_config

// The back end alone leaves most shared constants unused
lint_off -rule UNUSEDPARAM -file "*hv_pkg.sv"
