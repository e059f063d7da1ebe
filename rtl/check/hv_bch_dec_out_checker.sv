// Assertions bound to hv_bch_dec_out
module hv_bch_dec_out_checker
  import hv_bch_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH = 8,
    localparam int unsigned CREDIT_W  = $clog2(OUT_DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    masks_valid,
    input logic                    masks_last_info,
    input logic                    masks_last,
    input word_t                   held,
    input logic                    take,
    input logic                    room,
    input logic     [CREDIT_W-1:0] outstanding,
    input logic                    push,
    input logic                    pop,
    input logic                    dropped,
    input logic                    fifo_full,
    input logic                    msg_out_tvalid,
    input logic                    msg_out_tready,
    input logic     [  WORD_W-1:0] msg_out_tdata,
    input logic                    msg_out_tlast,
    input logic     [  USER_W-1:0] msg_out_tuser,
    input logic                    codeword_sent,
    input outcome_t                outcome,
    input logic                    busy
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic out_fire;
  logic holding_q;

  assign out_fire = msg_out_tvalid && msg_out_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) holding_q <= 1'b0;
    else if (masks_valid) holding_q <= masks_last_info;
  end

  // Reset
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !msg_out_tvalid && !room)
  else $error("msg_out offered or credit given in reset");

  controls_known :
  assert property (!$isunknown({masks_valid, take, room, push, pop, msg_out_tvalid, busy}))
  else $error("unknown output-stage control");

  // Words from Chien search: the last information word, then the parity word
  mask_flags_known :
  assert property (masks_valid |-> !$isunknown({masks_last_info, masks_last}))
  else $error("unknown word flags from Chien search");

  parity_after_last_info :
  assert property (masks_valid |-> masks_last == holding_q)
  else $error("parity word without a held last information word, or a word between them");

  not_both_ends :
  assert property (masks_valid |-> !(masks_last_info && masks_last))
  else $error("word marked both last information word and parity word");

  // Credits
  take_needs_room :
  assert property (take |-> room)
  else $error("buffer read without room");

  credits_in_range :
  assert property (outstanding <= CREDIT_W'(OUT_DEPTH))
  else $error("%0d credits out, above the depth", $sampled(outstanding));

  credits_not_negative :
  assert property (outstanding == '0 |-> CREDIT_W'(pop) + CREDIT_W'(dropped) == '0)
  else $error("word left the output stage with no credit out");

  no_push_when_full :
  assert property (push |-> !fifo_full)
  else $error("word pushed into a full output FIFO");

  // Output stream
  output_holds :
  assert property (msg_out_tvalid && !msg_out_tready |=> msg_out_tvalid && $stable(
      {msg_out_tdata, msg_out_tlast, msg_out_tuser}
  ))
  else $error("msg_out word dropped or changed before its transfer");

  user_only_on_last :
  assert property (msg_out_tvalid && !msg_out_tlast |-> msg_out_tuser == '0)
  else $error("msg_out tuser set on a word without tlast");

  data_known :
  assert property (msg_out_tvalid |-> !$isunknown({msg_out_tdata, msg_out_tlast, msg_out_tuser}))
  else $error("unknown msg_out word");

  count_in_range :
  assert property (msg_out_tvalid && msg_out_tlast |->
      msg_out_tuser[USER_COUNT+:COUNT_W] <= COUNT_W'(CORRECTABLE))
  else $error("outcome count above t");

  // Events
  codeword_sent_on_last :
  assert property (codeword_sent == (out_fire && msg_out_tlast))
  else $error("codeword_sent differs from the tlast transfer");

  outcome_with_event :
  assert property (codeword_sent |-> outcome == msg_out_tuser)
  else $error("event outcome differs from msg_out tuser");

  busy_with_words :
  assert property (outstanding != '0 || msg_out_tvalid |-> busy)
  else $error("output stage holds a word and is not busy");

  // The hold register takes only a codeword's last information word
  held_only_last_info :
  assert property (!(masks_valid && masks_last_info) && !$isunknown(held) |=> held == $past(held))
  else $error("hold register written by a word other than a last information word");

  // No credit is offered in the cycle after a reset cycle, while the count is still cleared
  room_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !room)
  else $error("room offered in the cycle after reset");

endmodule
