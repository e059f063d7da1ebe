[tasks]
egress_credit egress_credit_hard: induction
egress_lead
egress_order egress_order_hard: induction arrays
egress_frame_ends
egress_frame_ends_hard
egress_beats
egress_bits

[options]
induction: mode prove
induction: depth 1
egress_lead: mode cover
egress_lead: depth 30
egress_frame_ends: mode prove
egress_frame_ends_hard: mode prove
egress_beats: mode bmc
egress_beats: depth 19
egress_bits: mode bmc
egress_bits: depth 14

[engines]
egress_credit: smtbmc yices
egress_credit_hard: smtbmc yices
# Bitwuzla takes a fifth of Yices's time on this proof, but longer on the three others
egress_order: smtbmc bitwuzla
egress_order_hard: smtbmc yices
egress_lead: smtbmc yices
egress_frame_ends: abc pdr
egress_frame_ends_hard: abc pdr
egress_beats: abc bmc3
egress_bits: abc bmc3

[script]
egress_credit: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_credit_hard: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=0 -G SOFT_EN=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_lead: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_order: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=4 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_order_hard: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=4 -G SOFT_EN=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_frame_ends: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=1 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_frame_ends_hard: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=1 -G SOFT_EN=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_beats: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=2 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
egress_bits: read_slang -D HV_LAYOUT --top hv_egress_formal -G PROOF=3 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_flow_if.sv hv_decision_if.sv hv_event_if.sv hv_egress.sv hv_egress_formal.sv
prep -top hv_egress_formal
~arrays: memory_map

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
