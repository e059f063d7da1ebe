// Assertions bound to hv_llr_ingress
module hv_llr_ingress_checker
  import hv_pkg::*;
#(
    parameter  int unsigned BUFFER_DEPTH   = 2,
    localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  llr_tvalid,
    input logic                  llr_tready,
    input logic [LLR_SLOT_W-1:0] llr_tdata,
    input logic                  llr_tlast,

    input logic advance,
    input logic take,
    input logic discard,
    input logic [BUFFER_COUNT_W-1:0] count,
    input logic held_one,
    input logic held_two,

    input slot_tag_t       chain_tag,
    input posterior_slot_t chain_posterior,
    input check_record_t   chain_check,
    input logic            chain_record_valid
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  function automatic logic posteriors_legal(posterior_slot_t values);
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      int value = int'($signed(values[symbol]));
      if ((value < -LLR_MAX || value > LLR_MAX) && value != POST_MAX) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // LLR stream
  llr_source_holds :
  assert property (llr_tvalid && !llr_tready |=> llr_tvalid && $stable({llr_tdata, llr_tlast}))
  else $error("LLR source changed a slot before its transfer");

  llr_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !llr_tready)
  else $error("llr_tready high during reset");

  // Input buffer
  accept_has_room :
  assert property (llr_tvalid && llr_tready |-> 32'(count) < BUFFER_DEPTH || (advance && take)
      || discard)
  else $error("LLR slot accepted into a full buffer");

  pop_has_slot :
  assert property ((advance && take) || discard |-> count != '0)
  else $error("pop from an empty input buffer");

  take_in_advance :
  assert property (take |-> advance)
  else $error("slot taken outside an advance");

  held_flags_match :
  assert property (held_one == (count >= BUFFER_COUNT_W'(1))
      && held_two == (count >= BUFFER_COUNT_W'(2)))
  else $error("held flags disagree with the buffer count %0d", count);

  // Chain input
  chain_holds_between_advances :
  assert property (!advance |=> $stable({chain_tag, chain_posterior, chain_record_valid}))
  else $error("chain_in changed without an advance");

  chain_check_zero :
  assert property (chain_check == '0)
  else $error("stage 0 check records are not zero");

  chain_posteriors_legal :
  assert property (chain_tag.valid |-> posteriors_legal(chain_posterior))
  else $error("posterior outside [-15, 15] and not forced");

  // The data registers hold no slot until two advances after reset
  logic [1:0] filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (advance && filled_q != 2'd2) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  empty_slot_zero :
  assert property (filled_q == 2'd2 && !chain_tag.valid |-> chain_posterior == '0)
  else $error("empty slot with nonzero posteriors");

  chain_record_on_start :
  assert property (chain_record_valid |-> chain_tag.first || chain_tag.error)
  else $error("record on a slot that starts nothing");

endmodule
