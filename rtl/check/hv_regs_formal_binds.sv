// Binding of the formal twins of the register file

bind hv_regs hv_regs_formal_checker regs_formal_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (dec_bank.active),
    .in_use          (in_use),
    .table_write     (ram_write_enable),
    .table_write_bank(ram_write_address[TABLE_ADDR_W-1]),
    .store_write     (store_write),
    .store_bank      (store_bank),
    .commit_pending  (commit_pending),
    .commit_walking  (u_commit.walking),
    .commit_reading  (u_commit.read_enable),
    .commit_issued   (u_commit.issued),
    .commit_bank     (u_commit.bank_q),
    .commit_done     (commit_done),
    .commit_success  (commit_success),
    .commit_rule     (commit_error_rule),
    .status_error    (commit_error_q),
    .status_rule     (error_rule_q)
);
