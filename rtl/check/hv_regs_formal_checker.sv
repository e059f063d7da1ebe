// Bank locks, commit ownership and rule report of the register file, as in its formal proof
module hv_regs_formal_checker
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned RULE_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] active,
    input logic [ BANKS-1:0] in_use,
    input logic              table_write,
    input logic [BANK_W-1:0] table_write_bank,
    input logic              store_write,
    input logic [BANK_W-1:0] store_bank,
    input logic              commit_pending,
    input logic              commit_walking,
    input logic              commit_reading,
    input logic              commit_issued,
    input logic [BANK_W-1:0] commit_bank,
    input logic              commit_done,
    input logic              commit_success,
    input logic [RULE_W-1:0] commit_rule,
    input logic              status_error,
    input logic [RULE_W-1:0] status_rule
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic [BANKS-1:0] locked;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      locked[b] = active == BANK_W'(b) || commit_pending && commit_bank == BANK_W'(b) || in_use[b];
    end
  end

  // In use in every cycle since the commit was requested
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n || !commit_pending) held <= 1'b1;
    else if (!in_use[commit_bank]) held <= 1'b0;
  end

  // Locks
  table_write_unlocked :
  assert property (table_write |-> !locked[table_write_bank])
  else $error("table write to locked bank %0d", $sampled(table_write_bank));

  store_write_unlocked :
  assert property (store_write |-> store_bank != active && !in_use[store_bank])
  else $error("compiled store of locked bank %0d written", $sampled(store_bank));

  // Active bank
  active_changes_on_success :
  assert property ($past(rst_n) && active != $past(active) |-> $past(commit_done && commit_success))
  else $error("active bank changed without a successful commit");

  success_switches_active :
  assert property (commit_done && commit_success |=> active != $past(active))
  else $error("successful commit left the active bank");

  // Commit ownership
  commit_bank_inactive :
  assert property (commit_pending |-> commit_bank != active)
  else $error("commit pending for the active bank");

  walk_bank_free :
  assert property (commit_walking |-> !in_use[commit_bank])
  else $error("commit walks bank %0d while it is in use", $sampled(commit_bank));

  held_in_use_blocks_commit :
  assert property (!(commit_done && held))
  else $error("commit completed although its bank stayed in use");

  // Commit progress
  free_bank_starts_walk :
  assert property (commit_pending && !commit_walking && !in_use[commit_bank] |=> commit_reading)
  else $error("commit did not start in the cycle after its bank became free");

  walk_stalls_one_cycle :
  assert property (commit_reading && !commit_issued && !commit_done |=>
      !commit_reading || commit_issued || commit_done)
  else $error("commit walk stalled two cycles in a row");

  drain_completes :
  assert property (commit_walking && !commit_reading |-> commit_done)
  else $error("commit walk drained without completing");

  // Rule report
  refusal_names_rule :
  assert property (commit_done && !commit_success |-> commit_rule != '0)
  else $error("refused commit names no rule");

  status_rule_with_error :
  assert property (status_error == (status_rule != '0))
  else $error("ERROR_RULE %0d disagrees with COMMIT_ERROR", $sampled(status_rule));

endmodule
