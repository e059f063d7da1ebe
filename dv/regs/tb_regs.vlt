`verilator_config

// The testbench forces the counters close to their limit to reach saturation
lint_off -rule MULTIDRIVEN -file "*rtl/hv_regs.sv" -match "*count_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/hv_ecc_regs.sv" -match "*count_q*"

// Integer task arguments used as narrow indices
lint_off -rule UNUSEDSIGNAL -file "*dv/regs/tb_regs.sv" -match "Bits of*"
