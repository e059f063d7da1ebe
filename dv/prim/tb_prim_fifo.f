dv/prim/tb_prim_pkg.sv
dv/prim/tb_fifo_lane.sv
dv/prim/tb_skid_lane.sv
dv/prim/tb_ram_lane.sv
dv/prim/tb_ram_secded_lane.sv
dv/prim/tb_prim_fifo.sv
