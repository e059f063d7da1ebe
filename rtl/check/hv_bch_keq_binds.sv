// Checker bind of the key-equation unit

bind hv_bch_keq hv_bch_keq_checker keq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .syndromes_valid (syndromes.valid),
    .syndromes_ready (syndromes.ready),
    .syndromes_record(syndromes.record),
    .locators_valid  (locators.valid),
    .locators_ready  (locators.ready),
    .locators_record (locators.record),
    .emit            (emit),
    .busy            (busy)
);
