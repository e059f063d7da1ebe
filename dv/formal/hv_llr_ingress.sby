[tasks]
ingress_buffer

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D HV_LAYOUT --top hv_llr_ingress_formal hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_ingress_if.sv hv_flow_if.sv hv_slot_if.sv hv_channel_if.sv hv_llr_ingress.sv hv_llr_ingress_formal.sv
prep -top hv_llr_ingress_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
rtl/hv_ingress_if.sv
rtl/hv_flow_if.sv
rtl/hv_slot_if.sv
rtl/hv_channel_if.sv
rtl/hv_llr_ingress.sv
dv/formal/hv_llr_ingress_formal.sv
