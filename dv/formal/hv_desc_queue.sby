[tasks]
desc_queue_stamps

[options]
mode prove
depth 2

[engines]
# Bitwuzla proves the induction step in a tenth of the time that Yices takes
smtbmc bitwuzla

[script]
read_slang --top hv_desc_queue_formal hv_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_bank_if.sv hv_desc_queue.sv hv_desc_queue_formal.sv
prep -top hv_desc_queue_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
rtl/hv_bank_if.sv
rtl/hv_desc_queue.sv
dv/formal/hv_desc_queue_formal.sv
