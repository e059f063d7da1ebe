-f rtl/prim/hv_prim.f
rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/hv_enc_pkg.sv
rtl/hv_slot_if.sv
rtl/hv_flow_if.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_decision_if.sv
rtl/hv_channel_if.sv
rtl/hv_event_if.sv
rtl/hv_ecc_if.sv
rtl/hv_apb_if.sv
rtl/hv_reg_access_if.sv
rtl/hv_irq_if.sv
rtl/hv_ingress_if.sv
rtl/hv_inject_if.sv
rtl/hv_record_found_if.sv
rtl/hv_shift_net.sv
rtl/hv_check_expand.sv
rtl/hv_cn_array.sv
rtl/hv_forced_mask.sv
rtl/hv_vn_update.sv
rtl/hv_window_taps.sv
rtl/hv_window_mem.sv
rtl/hv_record_queue.sv
rtl/hv_settle.sv
rtl/hv_record_store.sv
rtl/hv_stage_ecc.sv
rtl/hv_stage.sv
rtl/hv_stage_chain.sv
rtl/hv_apb_completer.sv
rtl/hv_irq_unit.sv
rtl/hv_commit.sv
rtl/hv_profile_store.sv
rtl/hv_ecc_regs.sv
rtl/hv_regs.sv
rtl/hv_desc_queue.sv
rtl/hv_desc_prep.sv
rtl/hv_frame_sched.sv
rtl/hv_llr_ingress.sv
rtl/hv_syndrome.sv
rtl/hv_egress.sv
rtl/hv_enc_desc.sv
rtl/hv_enc_gearbox.sv
rtl/hv_enc_parity.sv
rtl/hv_encoder.sv
rtl/hv_fec_top.sv
