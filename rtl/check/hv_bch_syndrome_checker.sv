// Assertions bound to hv_bch_syndrome
module hv_bch_syndrome_checker
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cw_in_tready,
    input logic held_valid,
    input logic held_ready,
    input logic held_last,

    input logic  words_valid,
    input logic  words_ready,
    input word_t words_data,
    input logic  words_last,

    input logic             syndromes_valid,
    input logic             syndromes_ready,
    input syndrome_record_t syndromes_record,

    input logic dec_framing
);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned PACKET_COUNT_W = WORD_INDEX_W + 2;
  localparam int unsigned SINCE_W = $clog2(KEQ_SPACING + 1);

  logic taken;
  logic push;
  logic close;

  assign taken = held_valid && held_ready;
  assign push  = words_valid && words_ready;
  assign close = push && words_last;

  // Our own count of the words of each packet, as they leave the input slice
  logic [PACKET_COUNT_W-1:0] packet_words;
  logic [WORD_INDEX_W:0] codeword_words;
  logic [SINCE_W-1:0] since_close;
  logic closed_once;
  logic record_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_words <= '0;
      codeword_words <= '0;
      since_close <= '0;
      closed_once <= 1'b0;
      record_pending <= 1'b0;
    end else begin
      if (taken) begin
        if (held_last) begin
          packet_words <= '0;
        end else if (packet_words != '1) begin
          packet_words <= packet_words + 1'b1;
        end
      end

      if (close) begin
        codeword_words <= '0;
      end else if (push) begin
        codeword_words <= codeword_words + 1'b1;
      end

      if (close) begin
        since_close <= '0;
        closed_once <= 1'b1;
      end else if (32'(since_close) < KEQ_SPACING) begin
        since_close <= since_close + 1'b1;
      end

      if (close) begin
        record_pending <= 1'b1;
      end else if (syndromes_valid && syndromes_ready) begin
        record_pending <= 1'b0;
      end
    end
  end

  logic first_of_packet;
  logic cut_position;
  logic past_cut;

  assign first_of_packet = packet_words == '0;
  assign cut_position = 32'(packet_words) == MAX_WORDS - 1;
  assign past_cut = 32'(packet_words) >= MAX_WORDS;

  // Reset
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !cw_in_tready && !words_valid)
  else $error("transfer offered or accepted during reset");

  controls_known :
  assert property (!$isunknown(
      {
        held_valid,
        held_ready,
        words_valid,
        words_ready,
        syndromes_valid,
        syndromes_ready,
        dec_framing
      }
  ))
  else $error("unknown handshake signal");

  // Handshakes
  word_holds :
  assert property (words_valid && !words_ready |=> words_valid && $stable(
      words_data
  ) && $stable(
      words_last
  ))
  else $error("word to the buffer dropped or changed while not taken");

  record_holds :
  assert property (syndromes_valid && !syndromes_ready |=> syndromes_valid && $stable(
      syndromes_record
  ))
  else $error("syndrome record dropped or changed while not taken");

  push_from_input :
  assert property (push |-> taken)
  else $error("word pushed without leaving the input slice");

  // Packets
  single_word_dropped :
  assert property (taken && first_of_packet && held_last |-> !push && dec_framing)
  else $error("one-word packet written or not counted");

  cut_words_dropped :
  assert property (taken && past_cut |-> !push)
  else $error("word past the cut written");

  last_on_closing_word :
  assert property (push |-> words_last == (held_last || cut_position))
  else $error("end bit not on exactly the closing word");

  cut_counted :
  assert property (dec_framing |-> taken && (first_of_packet ? held_last : cut_position && !held_last))
  else $error("framing event on no one-word packet or cut");

  codeword_in_range :
  assert property (push |-> 32'(codeword_words) < MAX_WORDS)
  else $error("codeword longer than %0d words", MAX_WORDS);

  // Closes and records
  closes_spaced :
  assert property (close && closed_once |-> 32'(since_close) >= KEQ_SPACING - 1)
  else $error("codewords closed %0d cycles apart", since_close + 1'b1);

  close_with_record_room :
  assert property (close |-> syndromes_ready)
  else $error("codeword closed without room for its record");

  record_in_time :
  assert property (close |-> ##[1:3] syndromes_valid && syndromes_ready)
  else $error("record not offered within three cycles of its last word");

  record_after_close :
  assert property (syndromes_valid |-> record_pending)
  else $error("record without a closed codeword");

endmodule
