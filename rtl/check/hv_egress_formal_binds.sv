// Binding of the formal twins of the egress

bind hv_egress hv_egress_formal_checker egress_formal_checker (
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
    .beat_last         (s5_beat.last),
    .beat_user         (s5_beat.user),
    .beat_data         (s5_beat.data)
);
