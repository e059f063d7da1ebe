// Checker binds of the encoder, the decoder output stage and the register file

bind hv_bch_enc hv_bch_enc_checker enc_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .msg_in_tvalid(msg_in.tvalid),
    .msg_in_tready(msg_in.tready),
    .msg_in_tlast (msg_in.tlast),
    .cw_out_tvalid(cw_out.tvalid),
    .cw_out_tready(cw_out.tready),
    .cw_out_tdata (cw_out.tdata),
    .cw_out_tlast (cw_out.tlast),
    .cw_out_tuser (cw_out.tuser),
    .message_sent (events.message_sent),
    .enc_framing  (events.enc_framing),
    .enc_active   (events.enc_active),
    .taken        (taken),
    .fold         (fold_q)
);

bind hv_bch_dec_out hv_bch_dec_out_checker #(
    .OUT_DEPTH(OUT_DEPTH)
) dec_out_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .masks_valid    (masks.valid),
    .masks_last_info(masks.last_info),
    .masks_last     (masks.last),
    .held           (held_q),
    .take           (credit.take),
    .room           (credit.room),
    .outstanding    (outstanding_q),
    .push           (push),
    .pop            (pop),
    .dropped        (dropped),
    .fifo_full      (fifo_full),
    .msg_out_tvalid (msg_out.tvalid),
    .msg_out_tready (msg_out.tready),
    .msg_out_tdata  (msg_out.tdata),
    .msg_out_tlast  (msg_out.tlast),
    .msg_out_tuser  (msg_out.tuser),
    .codeword_sent  (events.codeword_sent),
    .outcome        (events.outcome),
    .busy           (busy)
);

bind hv_bch_regs hv_bch_regs_checker regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr         (apb.paddr),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .pwdata        (apb.pwdata),
    .pstrb         (apb.pstrb),
    .prdata        (apb.prdata),
    .pready        (apb.pready),
    .pslverr       (apb.pslverr),
    .irq           (irq),
    .irq_set       (irq_set),
    .irq_status    (interrupts.status),
    .irq_enable    (interrupts.enable),
    .enc_framing   (events.enc_framing),
    .dec_framing   (events.dec_framing),
    .codeword_sent (events.codeword_sent),
    .outcome_fail  (events.outcome.fail),
    .clear_counters(clear_counters),
    .count_step    (count_step),
    .count         (count_q)
);
