`verilator_config

// At 57 data bits every 6-bit syndrome names a data bit, so the decoder's range check always holds
lint_off -rule CMPCONST -file "*/prim/hv_secded_decode.sv" -match "*limited range*"
