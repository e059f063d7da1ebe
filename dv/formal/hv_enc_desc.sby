[tasks]
enc_desc_queue

[options]
mode prove
depth 4

[engines]
# Bitwuzla takes half of Yices's time
smtbmc bitwuzla

[script]
read_slang -D HV_LAYOUT --top hv_enc_desc_formal hv_pkg.sv hv_enc_pkg.sv hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_table_if.sv hv_bank_if.sv hv_desc_queue.sv hv_enc_desc.sv hv_enc_desc_formal.sv
prep -top hv_enc_desc_formal
memory_map

[files]
rtl/hv_pkg.sv
rtl/hv_enc_pkg.sv
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_desc_queue.sv
rtl/hv_enc_desc.sv
dv/formal/hv_enc_desc_formal.sv
