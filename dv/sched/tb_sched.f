rtl/hv_pkg.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_flow_if.sv
rtl/hv_slot_if.sv
rtl/hv_channel_if.sv
rtl/hv_ingress_if.sv
rtl/hv_desc_queue.sv
rtl/hv_desc_prep.sv
rtl/hv_frame_sched.sv
rtl/hv_llr_ingress.sv
rtl/check/hv_frame_sched_checker.sv
rtl/check/hv_llr_ingress_checker.sv
rtl/check/hv_sched_binds.sv
dv/sched/sched_ref_pkg.sv
dv/sched/tb_sched.sv
