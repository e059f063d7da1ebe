-f rtl/check/hv_check.f
rtl/check/hv_cn_array_checker.sv
rtl/check/hv_window_mem_checker.sv
rtl/check/hv_record_queue_checker.sv
rtl/check/hv_stage_checker.sv
rtl/check/hv_stage_ecc_checker.sv
rtl/check/hv_stage_binds.sv
rtl/check/hv_regs_checker.sv
rtl/check/hv_ecc_regs_checker.sv
rtl/check/hv_regs_binds.sv
rtl/check/hv_frame_sched_checker.sv
rtl/check/hv_llr_ingress_checker.sv
rtl/check/hv_sched_binds.sv
rtl/check/hv_syndrome_checker.sv
rtl/check/hv_egress_checker.sv
rtl/check/hv_back_binds.sv
rtl/check/hv_encoder_checker.sv
rtl/check/hv_encoder_binds.sv
rtl/check/hv_fifo_formal_checker.sv
rtl/check/hv_skid_buf_formal_checker.sv
rtl/check/hv_prim_formal_binds.sv
rtl/check/hv_regs_formal_checker.sv
rtl/check/hv_regs_formal_binds.sv
rtl/check/hv_egress_formal_checker.sv
rtl/check/hv_egress_formal_binds.sv
rtl/check/hv_enc_desc_formal_checker.sv
rtl/check/hv_enc_desc_formal_binds.sv
rtl/check/hv_record_queue_formal_checker.sv
rtl/check/hv_record_queue_formal_binds.sv
rtl/check/hv_frame_sched_formal_checker.sv
rtl/check/hv_frame_sched_formal_binds.sv
rtl/check/hv_llr_ingress_formal_checker.sv
rtl/check/hv_llr_ingress_formal_binds.sv
rtl/check/hv_desc_queue_formal_checker.sv
rtl/check/hv_desc_queue_formal_binds.sv
