// Binding of the formal twins of the egress

bind hv_egress hv_egress_formal_checker #(
    .SOFT_EN  (SOFT_EN),
    .ELEMENT_W(ELEMENT_W)
) egress_formal_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .advance           (advance),
    .push              (push),
    .full              (unused_full),
    .tag               (decision.tag),
    .hard              (decision.hard),
    .record_valid      (decision.record_valid),
    .record_tag        (decision.record.tag),
    .record_ksel       (decision.record.profile.ksel),
    .record_forced_slot(decision.record.forced_slot),
    .record_forced_info(decision.record.forced_info),
    .syndrome_weight   (decision.syndrome_weight),
    .ecc               (decision.ecc),
    .beat_last         (s5_beat.last),
    .beat_user         (s5_beat.user),
    .beat_data         (s5_beat.data),
    .beat_marker       (s4_step.marker),
    .beat_flush        (s4_step.flush),
    .beat_elements     (gear[BEAT_W-1:0]),
    .dec_out_tvalid    (dec_out_tvalid),
    .dec_out_tready    (dec_out_tready),
    .dec_out_tdata     (dec_out_tdata),
    .dec_out_tlast     (dec_out_tlast),
    .dec_out_tuser     (dec_out_tuser),
    .soft_out_tvalid   (soft_out_tvalid),
    .soft_out_tready   (soft_out_tready),
    .soft_out_tdata    (soft_out_tdata),
    .soft_out_tlast    (soft_out_tlast)
);
