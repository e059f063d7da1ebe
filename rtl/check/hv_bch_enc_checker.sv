// Assertions bound to hv_bch_enc
module hv_bch_enc_checker
  import hv_bch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              msg_in_tvalid,
    input logic              msg_in_tready,
    input logic              msg_in_tlast,
    input logic              cw_out_tvalid,
    input logic              cw_out_tready,
    input logic [WORD_W-1:0] cw_out_tdata,
    input logic              cw_out_tlast,
    input logic              cw_out_tuser,
    input logic              message_sent,
    input logic              enc_framing,
    input logic              enc_active,
    input logic              taken,
    input logic              fold
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Own count of the words of the current msg_in packet, through tlast
  logic in_fire;
  logic out_fire;
  logic closing;
  logic [INFO_WORDS_W:0] packet_words_q;
  logic [INFO_WORDS_W:0] codeword_words_q;

  assign in_fire = msg_in_tvalid && msg_in_tready;
  assign out_fire = cw_out_tvalid && cw_out_tready;
  assign closing = in_fire && packet_words_q < (INFO_WORDS_W + 1)'(MAX_INFO_WORDS) &&
      (msg_in_tlast || packet_words_q == (INFO_WORDS_W + 1)'(MAX_INFO_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_words_q   <= '0;
      codeword_words_q <= '0;
    end else begin
      if (in_fire) begin
        if (msg_in_tlast) packet_words_q <= '0;
        else if (packet_words_q != '1) packet_words_q <= packet_words_q + 1'b1;
      end
      if (out_fire) codeword_words_q <= cw_out_tlast ? '0 : codeword_words_q + 1'b1;
    end
  end

  // Reset
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !msg_in_tready && !cw_out_tvalid)
  else $error("encoder transfer offered or accepted in reset");

  controls_known :
  assert property (!$isunknown(
      {msg_in_tready, cw_out_tvalid, message_sent, enc_framing, enc_active}
  ))
  else $error("unknown encoder control");

  // Output stream
  output_holds :
  assert property (cw_out_tvalid && !cw_out_tready |=> cw_out_tvalid && $stable(
      {cw_out_tdata, cw_out_tlast, cw_out_tuser}
  ))
  else $error("cw_out word dropped or changed before its transfer");

  user_zero :
  assert property (cw_out_tuser == 1'b0)
  else $error("cw_out tuser set");

  data_known :
  assert property (cw_out_tvalid |-> !$isunknown({cw_out_tdata, cw_out_tlast}))
  else $error("unknown cw_out word");

  codeword_length :
  assert property (out_fire |-> cw_out_tlast ? codeword_words_q != '0 :
      codeword_words_q < (INFO_WORDS_W + 1)'(MAX_INFO_WORDS))
  else $error("cw_out codeword of %0d information words", $sampled(codeword_words_q));

  // Input stream: the one cycle without tready per message is the parity cycle
  parity_cycle_not_ready :
  assert property (closing |=> !msg_in_tready)
  else $error("msg_in ready in the parity cycle");

  ready_unless_parity :
  assert property ($past(
      cw_out_tready, 1
  ) && $past(
      cw_out_tready, 2
  ) && !msg_in_tready |-> $past(
      closing
  ))
  else $error("msg_in not ready with cw_out ready outside a parity cycle");

  // Events
  message_sent_on_parity :
  assert property (message_sent == (out_fire && cw_out_tlast))
  else $error("message_sent differs from the parity word's transfer");

  framing_on_cut :
  assert property (enc_framing == (closing && !msg_in_tlast))
  else $error("enc_framing differs from the 255th word taken without tlast");

  idle_holds_nothing :
  assert property (!enc_active |-> !cw_out_tvalid && packet_words_q == '0)
  else $error("encoder not active while it holds a word or is inside a message");

  // Each word's product is folded into the remainder once, in the cycle after the word is taken
  fold_after_take :
  assert property (fold == $past(taken))
  else $error("remainder folded in a cycle that follows no taken word");

endmodule
