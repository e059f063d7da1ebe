[tasks]
sched_order
sched_slots
sched_advance

[options]
mode prove
sched_order: depth 2
sched_slots: depth 2

[engines]
sched_order: smtbmc yices
sched_slots: smtbmc yices
sched_advance: abc pdr

[script]
sched_order: read_slang -D HV_LAYOUT --top hv_frame_sched_formal -G PROOF=0 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_desc_queue.sv hv_table_if.sv hv_bank_if.sv hv_ingress_if.sv hv_flow_if.sv hv_slot_if.sv hv_channel_if.sv hv_desc_prep.sv hv_frame_sched.sv hv_llr_ingress.sv hv_frame_sched_formal.sv
sched_slots: read_slang -D HV_LAYOUT --top hv_frame_sched_formal -G PROOF=1 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_desc_queue.sv hv_table_if.sv hv_bank_if.sv hv_ingress_if.sv hv_flow_if.sv hv_slot_if.sv hv_channel_if.sv hv_desc_prep.sv hv_frame_sched.sv hv_llr_ingress.sv hv_frame_sched_formal.sv
sched_advance: read_slang -D HV_LAYOUT --top hv_frame_sched_formal -G PROOF=2 hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_desc_queue.sv hv_table_if.sv hv_bank_if.sv hv_ingress_if.sv hv_flow_if.sv hv_slot_if.sv hv_channel_if.sv hv_desc_prep.sv hv_frame_sched.sv hv_llr_ingress.sv hv_frame_sched_formal.sv
prep -top hv_frame_sched_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
rtl/hv_desc_queue.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_ingress_if.sv
rtl/hv_flow_if.sv
rtl/hv_slot_if.sv
rtl/hv_channel_if.sv
rtl/hv_desc_prep.sv
rtl/hv_frame_sched.sv
rtl/hv_llr_ingress.sv
dv/formal/hv_frame_sched_formal.sv
