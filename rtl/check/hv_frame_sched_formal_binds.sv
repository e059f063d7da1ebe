// Binding of the formal twin of the frame scheduler

bind hv_frame_sched hv_frame_sched_formal_checker frame_sched_formal_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_accept      (desc_queue.desc_accept),
    .descriptor_tag   (desc_queue.incoming.tag),
    .descriptor_length(desc_queue.incoming.length),
    .credit           (flow.credit),
    .advance_next     (advance_next),
    .advance          (advance_q),
    .tag              (tag_q),
    .take             (take_q),
    .discard          (discard_q),
    .held_one         (ingress.held_one),
    .held_two         (ingress.held_two),
    .record_valid     (record_valid_q),
    .record_error     (next_record.record.error),
    .record_tag       (next_record.record.tag),
    .record_length    (next_record.record.length),
    .in_frame         (walk_q == WALK_FRAME || walk_q == WALK_PADDING),
    .taking           (walk_q == WALK_FRAME)
);
