// Checker binds for the decoder stage

bind hv_window_mem hv_window_mem_checker window_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .read_bank_row(read_bank_row),
    .read_bank_slot(read_bank_slot),
    .write_bank_row(write_bank_row),
    .write_bank_slot(write_bank_slot),
    .read_enable_q(read_enable_q),
    .read_word_q(read_word_q),
    .write_enable_q(write_enable_q),
    .write_word_q(write_word_q),
    .bank_flip(bank_flip)
);

bind hv_stage hv_stage_checker stage_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance_next(advance_next),
    .in_tag(in_tag),
    .in_posterior(in_posterior),
    .in_check(in_check),
    .in_record_valid(in_record_valid),
    .in_record(in_record),
    .out_tag(out_tag),
    .out_posterior(out_posterior),
    .out_check(out_check),
    .out_record_valid(out_record_valid),
    .out_record(out_record)
);

bind hv_stage_ecc hv_stage_ecc_checker #(
    .ECC_EN(ECC_EN)
) ecc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .exit_live(exit_live),
    .out_ecc(out_ecc),
    .inject_arm(inject_arm),
    .inject_applied(inject_applied),
    .ecc_event(ecc_event)
);

bind hv_record_queue hv_record_queue_checker record_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .depart(depart),
    .finish(finish),
    .free(free),
    .held(held),
    .departed(departed),
    .finished(finished),
    .oldest(oldest),
    .next_free(next_free),
    .departing(departing),
    .finishing(finishing)
);
