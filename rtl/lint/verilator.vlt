`verilator_config

// Read by the RAM and the FIFO only, so a lint build of the skid buffer alone leaves it unused
lint_off -rule UNUSEDPARAM -file "*/prim/hv_prim_pkg.sv" -match "*FLOP_ARRAY_MAX_BITS*"
