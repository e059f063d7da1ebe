[tasks]
fifo_flops
fifo_flops_odd
fifo_ram
fifo_ram_odd

[options]
mode prove

[engines]
abc pdr

[script]
fifo_flops: read_slang --top hv_fifo_formal -G DEPTH=4 -G WIDTH=4 hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
fifo_flops_odd: read_slang --top hv_fifo_formal -G DEPTH=3 -G WIDTH=4 hv_prim_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
fifo_ram: read_slang --top hv_fifo_formal -G DEPTH=4 -G WIDTH=5 hv_prim_small_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
fifo_ram_odd: read_slang --top hv_fifo_formal -G DEPTH=5 -G WIDTH=4 hv_prim_small_pkg.sv hv_ram_1r1w.sv hv_fifo.sv hv_fifo_formal.sv
prep -top hv_fifo_formal
memory_map

[files]
rtl/prim/hv_prim_pkg.sv
rtl/prim/hv_ram_1r1w.sv
rtl/prim/hv_fifo.sv
dv/formal/hv_prim_small_pkg.sv
dv/formal/hv_fifo_formal.sv
