-f dv/bond_lane/bond_lane_rtl.f
rtl/check/hv_bond_framer_checker.sv
rtl/check/hv_bond_llr_lane_checker.sv
rtl/check/hv_bond_join_checker.sv
rtl/check/hv_bond_status_checker.sv
rtl/check/hv_bond_lane_binds.sv
dv/bond_lane/tb_bond_lane.sv
