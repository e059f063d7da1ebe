`verilator_config

// The codec imports the FEC's package for the APB widths alone
lint_off -rule UNUSEDPARAM -file "*/hv_pkg.sv"

// Latency and tuser constants of the specification, read by the testbenches and not by the design
lint_off -rule UNUSEDPARAM -file "*/bch/hv_bch_pkg.sv" -match "*_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*/bch/hv_bch_pkg.sv" -match "*USER_*"
