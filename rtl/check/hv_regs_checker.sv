// Assertions on the register file: APB protocol, locks and commit
module hv_regs_checker
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COMMIT_LIMIT = 4096,
    localparam int unsigned MAX_WAIT_STATES = 2
) (
    input clk,
    input rst_n,

    // APB
    input psel,
    input penable,
    input pwrite,
    input [APB_DATA_W-1:0] prdata,
    input pready,
    input pslverr,
    input irq,

    // Banks
    input [BANK_W-1:0] dec_active,
    input [BANK_W-1:0] enc_active,
    input [BANKS-1:0] in_use,
    input [BANKS-1:0] locked,
    input table_write,
    input [BANK_W-1:0] table_write_bank,

    // Commit
    input commit_pending,
    input commit_walking,
    input [BANK_W-1:0] commit_bank,
    input commit_done,
    input commit_success,
    input store_write,
    input [BANK_W-1:0] store_bank,

    // Lookups
    input dec_request,
    input [BANK_W-1:0] dec_request_bank,
    input dec_response_valid,
    input enc_request,
    input [BANK_W-1:0] enc_request_bank,
    input enc_response_valid,

    // Interrupt
    input [11:0] irq_status,
    input [11:0] irq_enable
);

  int unsigned walk_cycles;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Reset outputs
  reset_outputs_low :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready && !pslverr && !irq && prdata == '0)
  else $error("APB or irq output active in reset");

  // APB protocol
  ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  error_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  read_data_only_on_read :
  assert property (prdata != '0 |-> pready && !pwrite)
  else $error("prdata nonzero outside a completing read");

  error_reads_zero :
  assert property (pslverr |-> prdata == '0)
  else $error("error response with read data");

  wait_states_bounded :
  assert property (psel && !penable |-> ##[1:MAX_WAIT_STATES+1] pready)
  else $error("transfer took more than %0d wait states", MAX_WAIT_STATES);

  // Banks and locks
  one_active_bank :
  assert property (dec_active == enc_active)
  else $error("bank outputs disagree");

  // A reset of one cycle returns the active bank to 0 in the cycle after it
  logic active_before;
  logic running_before;

  always_ff @(posedge clk) begin
    active_before  <= dec_active;
    running_before <= rst_n;
  end

  active_changes_on_commit :
  assert property (running_before && dec_active != active_before |-> $past(
      commit_done && commit_success
  ))
  else $error("active bank changed without a successful commit");

  commit_success_switches :
  assert property (commit_done && commit_success |=> dec_active != $past(dec_active))
  else $error("successful commit left the active bank");

  locked_bank_not_written :
  assert property (table_write |-> !locked[table_write_bank])
  else $error("write to locked bank %0d", table_write_bank);

  active_bank_locked :
  assert property (locked[dec_active])
  else $error("active bank not locked");

  // Commit
  commit_bank_inactive :
  assert property (commit_walking |-> commit_bank != dec_active)
  else $error("commit walks the active bank");

  commit_bank_free :
  assert property (commit_walking |-> !in_use[commit_bank])
  else $error("committed bank in use during the walk");

  store_bank_unused :
  assert property (store_write |-> store_bank != dec_active && !in_use[store_bank])
  else $error("compiled store written for a bank in use");

  pending_ends_with_done :
  assert property (!commit_pending && $past(commit_pending) |-> $past(commit_done))
  else $error("commit pending cleared without completion");

  done_while_walking :
  assert property (commit_done |-> commit_walking)
  else $error("commit completed outside the walk");

  always_ff @(posedge clk) begin
    if (!rst_n || !commit_walking) walk_cycles <= 0;
    else walk_cycles <= walk_cycles + 1;
  end

  commit_time_bounded :
  assert property (walk_cycles < COMMIT_LIMIT)
  else $error("commit walk longer than %0d cycles", COMMIT_LIMIT);

  // Lookups never name the bank being compiled
  dec_lookup_not_compiling :
  assert property (commit_walking && dec_request |-> dec_request_bank != commit_bank)
  else $error("decoder lookup of the bank being compiled");

  enc_lookup_not_compiling :
  assert property (commit_walking && enc_request |-> enc_request_bank != commit_bank)
  else $error("encoder lookup of the bank being compiled");

  dec_response_next_cycle :
  assert property ($past(rst_n) |-> dec_response_valid == $past(dec_request))
  else $error("decoder lookup response not one cycle after its request");

  enc_response_next_cycle :
  assert property ($past(rst_n) |-> enc_response_valid == $past(enc_request))
  else $error("encoder lookup response not one cycle after its request");

  // Interrupt
  irq_follows_status :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

endmodule
