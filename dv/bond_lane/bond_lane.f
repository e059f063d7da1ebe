-f rtl/prim/hv_prim.f
-f dv/bond_lane/bond_lane_rtl.f
dv/bond_lane/bond_lane_top.sv
