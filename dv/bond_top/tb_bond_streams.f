rtl/hv_pkg.sv
rtl/hv_bond_pkg.sv
rtl/hv_stream_if.sv
rtl/hv_bond_fork.sv
rtl/hv_bond_enc_out.sv
rtl/check/hv_bond_fork_checker.sv
rtl/check/hv_bond_enc_out_checker.sv
dv/bond_top/tb_bond_fork_lane.sv
dv/bond_top/tb_bond_streams.sv
