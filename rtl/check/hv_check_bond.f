-f rtl/check/hv_check_top.f
rtl/check/hv_bond_apb_checker.sv
rtl/check/hv_bond_regs_checker.sv
rtl/check/hv_bond_lockstep_checker.sv
rtl/check/hv_bond_shell_binds.sv
rtl/check/hv_bond_framer_checker.sv
rtl/check/hv_bond_llr_lane_checker.sv
rtl/check/hv_bond_join_checker.sv
rtl/check/hv_bond_status_checker.sv
rtl/check/hv_bond_lane_binds.sv
rtl/check/hv_bond_fork_checker.sv
rtl/check/hv_bond_enc_out_checker.sv
rtl/check/hv_bond_top_checker.sv
rtl/check/hv_bond_top_binds.sv
