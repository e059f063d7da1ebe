// Binding of the formal twin of the window

bind hv_window_mem hv_window_mem_formal_checker window_formal_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .entry_address(entry_address),
    .entry_posterior(entry_posterior),
    .read_slot_valid(read_slot_valid),
    .read_in_frame(read_in_frame),
    .read_bank_row(read_bank_row),
    .write_bank_row(write_bank_row),
    .write_bank_slot(write_bank_slot),
    .entry_line(entry_pipe[ENTRY_STEPS]),
    .write_enable_q(write_enable_q),
    .write_word_q(write_word_q)
);
