// Binding of the formal twin of the frame record queue

bind hv_record_queue hv_record_queue_formal_checker record_queue_formal_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .push         (push),
    .push_tag     (push_record.tag),
    .depart       (depart),
    .finish       (finish),
    .free         (free),
    .held         (held),
    .oldest       (oldest),
    .next_free    (next_free),
    .departing    (departing),
    .finishing    (finishing),
    .departing_tag(records[departing].tag)
);
