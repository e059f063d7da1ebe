`verilator_config

// The testbench forces the counters close to their limit to reach saturation
lint_off -rule MULTIDRIVEN -file "*rtl/hv_bond_regs.sv" -match "*count_q*"
