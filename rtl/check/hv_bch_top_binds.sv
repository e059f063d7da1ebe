// Checker binds of the record queues in the codec's top level

bind hv_bch_top hv_bch_queue_checker #(
    .DEPTH(hv_bch_pkg::SYNDROME_QUEUE_DEPTH)
) syndrome_queue_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (syndromes.valid),
    .in_ready (syndromes.ready),
    .out_valid(queued_syndromes.valid),
    .out_ready(queued_syndromes.ready),
    .count    (syndrome_queue_count)
);

bind hv_bch_top hv_bch_queue_checker #(
    .DEPTH(hv_bch_pkg::LOCATOR_QUEUE_DEPTH)
) locator_queue_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (locators.valid),
    .in_ready (locators.ready),
    .out_valid(queued_locators.valid),
    .out_ready(queued_locators.ready),
    .count    (locator_queue_count)
);
