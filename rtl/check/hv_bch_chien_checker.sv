// Assertions bound to hv_bch_chien
module hv_bch_chien_checker
  import hv_bch_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        locators_valid,
    input logic                        locators_ready,
    input logic     [INFO_WORDS_W-1:0] locators_info_words,
    input logic                        locators_beyond,
    input logic                        search_valid,
    input logic                        search_last,
    input logic                        search_start_ready,
    input logic                        masks_valid,
    input word_t                       masks_mask,
    input logic                        masks_last_info,
    input logic                        masks_last,
    input outcome_t                    masks_outcome,
    input logic                        busy
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal, so that the edge leaving reset is checked against
  // values driven after it
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Words of the codeword being read, counted here on their own
  logic first_q;
  logic [WORD_INDEX_W:0] index_q;
  logic [INFO_WORDS_W-1:0] info_words_q;
  logic beyond_q;
  logic [WORD_INDEX_W:0] index;
  logic [INFO_WORDS_W-1:0] info_words;
  logic read_beyond;
  logic last_info_owed_q;

  assign index = first_q ? '0 : index_q;
  assign info_words = first_q ? locators_info_words : info_words_q;
  assign read_beyond = first_q ? locators_beyond : beyond_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      index_q <= '0;
      last_info_owed_q <= 1'b0;
    end else begin
      if (search_valid) begin
        first_q <= search_last;
        index_q <= index + 1'b1;
      end
      if (masks_valid && masks_last_info) last_info_owed_q <= 1'b1;
      else if (masks_valid && masks_last) last_info_owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid && first_q) begin
      info_words_q <= locators_info_words;
      beyond_q <= locators_beyond;
    end
  end

  controls_known :
  assert property (!$isunknown(
      {locators_valid, locators_ready, search_valid, search_start_ready, masks_valid, busy}
  ))
  else $error("unknown handshake signal");

  read_known :
  assert property (search_valid |-> !$isunknown(search_last))
  else $error("unknown end bit on a read");

  masks_known :
  assert property (masks_valid |-> !$isunknown(
      {masks_mask, masks_last_info, masks_last, masks_outcome}
  ))
  else $error("unknown mask, flag or outcome");

  start_ready_is_record :
  assert property (search_start_ready == locators_valid)
  else $error("start_ready differs from the record's presence");

  record_on_first_word :
  assert property (search_valid && first_q |-> locators_valid)
  else $error("first word read without a locator record");

  pop_on_first_word :
  assert property (locators_ready |-> search_valid && first_q)
  else $error("locator record popped outside a first word");

  first_word_pops :
  assert property (search_valid && first_q |-> locators_ready)
  else $error("first word read without popping its record");

  // The parity word is word W of its codeword
  parity_word_index :
  assert property (search_valid && search_last |-> index == (WORD_INDEX_W + 1)'(info_words))
  else $error("end bit on word %0d of a codeword of %0d information words", index, info_words);

  words_within_codeword :
  assert property (search_valid && !search_last |-> index < (WORD_INDEX_W + 1)'(info_words))
  else $error("word %0d read past the parity word of %0d information words", index, info_words);

  mask_latency :
  assert property ($past(
      rst_n, 1
  ) && $past(
      rst_n, CHIEN_LATENCY
  ) |-> masks_valid == $past(
      search_valid, CHIEN_LATENCY
  ))
  else $error("mask not exactly %0d cycles after its read", CHIEN_LATENCY);

  last_follows_read :
  assert property (masks_valid |-> masks_last == $past(search_last, CHIEN_LATENCY))
  else $error("mask end bit differs from the word read");

  flags_only_when_valid :
  assert property (!masks_valid |-> !masks_last && !masks_last_info)
  else $error("mask flag without a word");

  mask_zero_beyond :
  assert property (masks_valid && $past(read_beyond, CHIEN_LATENCY) |-> masks_mask == '0)
  else $error("bits flipped on a codeword beyond t");

  outcome_beyond :
  assert property (masks_valid && masks_last && $past(
      read_beyond, CHIEN_LATENCY
  ) |-> masks_outcome.fail && masks_outcome.count == '0)
  else $error("codeword beyond t without FAIL or with a count");

  outcome_framing :
  assert property (masks_valid && masks_last && masks_outcome.framing |-> masks_outcome.fail)
  else $error("framing outcome without FAIL");

  outcome_only_on_last :
  assert property (masks_valid && !masks_last |-> masks_outcome == '0)
  else $error("outcome on a word other than the parity word");

  last_info_before_last :
  assert property (masks_valid && masks_last |-> last_info_owed_q)
  else $error("parity word without a last information word before it");

  one_last_info :
  assert property (masks_valid && masks_last_info |-> !last_info_owed_q && !masks_last)
  else $error("second last information word in a codeword");

  busy_inside_codeword :
  assert property (!first_q || masks_valid |-> busy)
  else $error("not busy while holding a codeword");

endmodule
