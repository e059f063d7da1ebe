[tasks]
record_queue
record_queue_layout

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
record_queue: read_slang --top hv_record_queue_formal hv_pkg.sv hv_stage_pkg.sv hv_record_queue.sv hv_record_queue_formal.sv
record_queue_layout: read_slang -D HV_LAYOUT --top hv_record_queue_formal hv_pkg.sv hv_stage_pkg.sv hv_record_queue.sv hv_record_queue_formal.sv
prep -top hv_record_queue_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/hv_record_queue.sv
dv/formal/hv_record_queue_formal.sv
