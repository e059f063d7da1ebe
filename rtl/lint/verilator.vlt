`verilator_config

// Read by the RAM and the FIFO only, so a lint build of the skid buffer alone leaves it unused
lint_off -rule UNUSEDPARAM -file "*/prim/hv_prim_pkg.sv" -match "*FLOP_ARRAY_MAX_BITS*"

// Latency constants of the specification, read by the testbenches and not by the design
lint_off -rule UNUSEDPARAM -file "*/hv_pkg.sv" -match "*DECODER_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*/hv_pkg.sv" -match "*ENCODER_LATENCY*"

// The decoder advance is kept in the top level as an observation point for the testbench
lint_off -rule UNUSEDSIGNAL -file "*/hv_fec_top.sv" -match "*advance*"

// The shell registers index their counters from the first one, and the shell latency is read by
// the testbenches
lint_off -rule UNUSEDPARAM -file "*/hv_bond_pkg.sv" -match "*SHELL_LANE0_MISSING*"
lint_off -rule UNUSEDPARAM -file "*/hv_bond_pkg.sv" -match "*SHELL_LANE1_EARLY*"
lint_off -rule UNUSEDPARAM -file "*/hv_bond_pkg.sv" -match "*SHELL_LANE1_MISSING*"
lint_off -rule UNUSEDPARAM -file "*/hv_bond_pkg.sv" -match "*SHELL_LLR_LATENCY*"
