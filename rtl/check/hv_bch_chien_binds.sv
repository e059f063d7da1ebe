// Checker bind of Chien search

bind hv_bch_chien hv_bch_chien_checker chien_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .locators_valid     (locators.valid),
    .locators_ready     (locators.ready),
    .locators_info_words(locators.record.info_words),
    .locators_beyond    (locators.record.beyond),
    .search_valid       (search.valid),
    .search_last        (search.last),
    .search_start_ready (search.start_ready),
    .masks_valid        (masks.valid),
    .masks_mask         (masks.mask),
    .masks_last_info    (masks.last_info),
    .masks_last         (masks.last),
    .masks_outcome      (masks.outcome),
    .busy               (busy)
);
