// Binding of the formal twins of the encoder descriptor queue

bind hv_enc_desc hv_enc_desc_formal_checker enc_desc_formal_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .desc_accept      (desc_queue.desc_accept),
    .descriptor_tag   (desc_queue.incoming.tag),
    .descriptor_length(desc_queue.incoming.length),
    .active           (bank.active),
    .in_use           (bank.in_use),
    .queue_full       (desc_queue.unused_queue_full),
    .record_push      (check_valid_q),
    .record_full      (unused_record_full),
    .lookup_valid     (lookup_valid_q),
    .lookup_stamp     (lookup_q.stamp),
    .record_pop       (record_pop),
    .record_error     (record.error),
    .record_tag       (record.tag),
    .record_length    (record.length)
);
