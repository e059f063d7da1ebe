[tasks]
secded_16
secded_32
secded_48
secded_57
secded_37

[options]
mode prove

[engines]
abc collapse; strash; pdr

[script]
secded_16: read_slang --top hv_secded_formal -G DATA_W=16 -G STORED_W=22 hv_prim_pkg.sv hv_secded_encode.sv hv_secded_decode.sv hv_secded_formal.sv
secded_32: read_slang --top hv_secded_formal -G DATA_W=32 -G STORED_W=39 hv_prim_pkg.sv hv_secded_encode.sv hv_secded_decode.sv hv_secded_formal.sv
secded_48: read_slang --top hv_secded_formal -G DATA_W=48 -G STORED_W=55 hv_prim_pkg.sv hv_secded_encode.sv hv_secded_decode.sv hv_secded_formal.sv
secded_57: read_slang --top hv_secded_formal -G DATA_W=57 -G STORED_W=64 hv_prim_pkg.sv hv_secded_encode.sv hv_secded_decode.sv hv_secded_formal.sv
secded_37: read_slang --top hv_secded_formal -G DATA_W=37 -G STORED_W=44 hv_prim_pkg.sv hv_secded_encode.sv hv_secded_decode.sv hv_secded_formal.sv
prep -top hv_secded_formal

[files]
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_secded_encode.sv
rtl/prim/hv_secded_decode.sv
dv/formal/hv_secded_formal.sv
