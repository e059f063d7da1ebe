// Binding of the formal twin of the shared descriptor queue

bind hv_desc_queue hv_desc_queue_formal_checker desc_queue_formal_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .desc_accept (desc_accept),
    .active      (bank.active),
    .in_use      (bank.in_use),
    .queue_full  (unused_queue_full),
    .head_valid  (head_valid),
    .head_stamp  (head.stamp),
    .pop         (pop),
    .copied      (copied),
    .copied_stamp(copied_stamp)
);
