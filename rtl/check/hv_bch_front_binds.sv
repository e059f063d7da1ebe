// Checker binds of the syndrome unit and the buffer

bind hv_bch_syndrome hv_bch_syndrome_checker syndrome_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cw_in_tready    (cw_in.tready),
    .held_valid      (held_valid),
    .held_ready      (held_ready),
    .held_last       (held_last),
    .words_valid     (words.valid),
    .words_ready     (words.ready),
    .words_data      (words.data),
    .words_last      (words.last),
    .syndromes_valid (syndromes.valid),
    .syndromes_ready (syndromes.ready),
    .syndromes_record(syndromes.record),
    .dec_framing     (events.dec_framing)
);

bind hv_bch_buffer hv_bch_buffer_checker buffer_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .words_valid       (words.valid),
    .words_ready       (words.ready),
    .words_last        (words.last),
    .search_valid      (search.valid),
    .search_last       (search.last),
    .search_start_ready(search.start_ready),
    .credit_take       (credit.take),
    .credit_room       (credit.room),
    .data_count        (data_count),
    .end_count         (end_count),
    .data_full         (data_full),
    .ripe              (ripe_q),
    .first_pending     (first_pending_q)
);
