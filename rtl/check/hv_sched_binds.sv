// Checker binds for the decoder front end

bind hv_frame_sched hv_frame_sched_checker frame_sched_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .desc_tvalid         (desc_tvalid),
    .desc_tready         (desc_tready),
    .desc_tdata          (desc_tdata),
    .credit              (flow.credit),
    .advance_next        (advance_next),
    .advance             (advance_q),
    .take                (take_q),
    .discard             (discard_q),
    .tag                 (tag_q),
    .record_valid        (record_valid_q),
    .record_error        (next_record.record.error),
    .record_length       (next_record.record.length),
    .record_number       (ingress.record.number),
    .record_marked       (ingress.record.marked),
    .record_skipped      (ingress.record.skipped),
    .held_one            (ingress.held_one),
    .in_frame            (walk_q == WALK_FRAME || walk_q == WALK_PADDING),
    .discarding          (walk_q == WALK_DISCARDING),
    .table_request       (profile_table.request),
    .table_response_valid(profile_table.response_valid),
    .in_use              (desc_queue.in_use_q),
    .stamp_count         (desc_queue.stamp_count_q)
);

bind hv_llr_ingress hv_llr_ingress_checker #(
    .BUFFER_DEPTH(BUFFER_DEPTH)
) llr_ingress_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .llr_tvalid        (llr_tvalid),
    .llr_tready        (llr_tready),
    .llr_tdata         (llr_tdata),
    .llr_tlast         (llr_tlast),
    .advance           (advance_q),
    .take              (control.take),
    .discard           (control.discard),
    .count             (count),
    .held_one          (held_one_q),
    .held_two          (held_two_q),
    .chain_tag         (chain_tag_q),
    .chain_posterior   (chain_posterior_q),
    .chain_check       (chain_in.check),
    .chain_record_valid(chain_record_valid_q)
);
