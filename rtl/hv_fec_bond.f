-f rtl/hv_fec.f
rtl/hv_bond_pkg.sv
rtl/hv_stream_if.sv
rtl/hv_bond_length_if.sv
rtl/hv_bond_flag_if.sv
rtl/hv_bond_event_if.sv
rtl/hv_bond_apb.sv
rtl/hv_bond_regs.sv
rtl/hv_bond_lockstep.sv
rtl/hv_bond_framer.sv
rtl/hv_bond_llr_lane.sv
rtl/hv_bond_join.sv
rtl/hv_bond_status.sv
rtl/hv_bond_fork.sv
rtl/hv_bond_enc_out.sv
rtl/hv_fec_bond.sv
