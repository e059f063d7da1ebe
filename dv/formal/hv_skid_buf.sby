[tasks]
skid_buf

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hv_skid_buf_formal -G WIDTH=4 hv_skid_buf.sv hv_skid_buf_formal.sv
prep -top hv_skid_buf_formal
memory_map

[files]
rtl/prim/hv_skid_buf.sv
dv/formal/hv_skid_buf_formal.sv
