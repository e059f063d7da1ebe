rtl/check/hv_ram_1r1w_checker.sv
rtl/check/hv_ram_1r1w_secded_checker.sv
rtl/check/hv_fifo_checker.sv
rtl/check/hv_skid_buf_checker.sv
rtl/check/hv_prim_binds.sv
