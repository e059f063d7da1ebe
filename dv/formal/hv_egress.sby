[tasks]
egress_credit
egress_frame_ends
egress_beats
egress_bits

[options]
egress_credit: mode prove
egress_frame_ends: mode prove
egress_beats: mode bmc
egress_beats: depth 19
egress_bits: mode bmc
egress_bits: depth 14

[engines]
egress_credit: abc pdr
egress_frame_ends: abc pdr
egress_beats: abc bmc3
egress_bits: abc bmc3

[script]
egress_credit: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_frame_ends: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=1 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_beats: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=2 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_bits: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=3 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
prep -top hv_egress_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
rtl/hv_flow_if.sv
rtl/hv_decision_if.sv
rtl/hv_event_if.sv
rtl/hv_egress.sv
dv/formal/hv_egress_formal.sv
