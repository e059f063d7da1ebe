// Checker binds for the decoder back end

bind hv_syndrome hv_syndrome_checker #(
    .SOFT_EN(SOFT_EN)
) syndrome_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .advance              (advance),
    .chain_tag            (chain_out.tag),
    .chain_record_valid   (chain_out.record_valid),
    .chain_record_error   (chain_out.record.error),
    .chain_length         (chain_out.record.length),
    .chain_ksel           (chain_out.record.profile.ksel),
    .chain_modulus        (chain_out.record.profile.modulus),
    .chain_delay          (chain_out.record.profile.delay),
    .chain_rotation       (chain_out.record.profile.rotation),
    .chain_skipped        (chain_out.record.skipped),
    .decision_tag         (decision.tag),
    .decision_record_valid(decision.record_valid),
    .decision_skipped     (decision.record.skipped),
    .decision_hard        (decision.hard),
    .decision_reliability (decision.reliability),
    .decision_weight      (decision.syndrome_weight),
    .corrected_ones       (corrected_events.corrected_ones),
    .corrected_zeros      (corrected_events.corrected_zeros)
);

bind hv_egress hv_egress_checker #(
    .FILL_W        (FILL_W),
    .SOFT_EN       (SOFT_EN),
    .OUTPUT_COUNT_W(OUTPUT_COUNT_W),
    .CREDIT_LIMIT  (OUTPUT_DEPTH - CREDIT_RESERVE)
) egress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .advance_next   (flow.advance_next),
    .credit         (flow.credit),
    .advance        (advance),
    .push           (push),
    .soft_push      (soft_push),
    .full           (unused_full),
    .soft_full      (unused_soft_full),
    .count          (output_count),
    .soft_count     (soft_count),
    .push_last      (push && s5_beat.last),
    .last_slot      (advance && s1_tag.valid && s1_tag.last),
    .kept           (kept),
    .fill           (fill),
    .events         (events.events),
    .dec_out_tvalid (dec_out_tvalid),
    .dec_out_tready (dec_out_tready),
    .dec_out_tdata  (dec_out_tdata),
    .dec_out_tlast  (dec_out_tlast),
    .dec_out_tuser  (dec_out_tuser),
    .soft_out_tvalid(soft_out_tvalid),
    .soft_out_tready(soft_out_tready),
    .soft_out_tdata (soft_out_tdata),
    .soft_out_tlast (soft_out_tlast)
);
