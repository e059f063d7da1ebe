rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_secded_encode.sv
rtl/prim/hv_secded_decode.sv
rtl/prim/hv_ram_1r1w_secded.sv
rtl/prim/hv_fifo.sv
rtl/prim/hv_skid_buf.sv
