// Decoder input of the BCH codec: passes each codeword's words on to the fixed-delay buffer and
// takes its odd syndromes S1 .. S15 and offsets alpha^(-j(n-1)) for the key-equation unit. The
// syndromes follow Horner's rule one word per cycle, with each word's contribution registered a
// cycle ahead of the accumulation, and the record is offered two cycles after the last word. Closing
// words are spaced KEQ_SPACING cycles apart, one-word packets are dropped, and packets without tlast
// in time are cut.
module hv_bch_syndrome
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hv_stream_if.sink cw_in,
    hv_bch_word_if.source words,
    hv_bch_syndrome_if.source syndromes,
    hv_bch_event_if.syndrome events,
    output logic busy
);

  localparam int unsigned SPACING_W = $clog2(KEQ_SPACING);
  localparam logic [WORD_INDEX_W-1:0] CUT_INDEX = WORD_INDEX_W'(MAX_WORDS - 1);

  typedef gf_t [FIELD_W-1:0] field_map_t;
  typedef gf_t [WORD_W-1:0] word_map_t;

  // Constant maps, as columns: bit i of the input adds column i to the result. The columns are
  // built by repeated steps of alpha, which keeps their evaluation within the lint tools' limits.
  function automatic gf_t times_alpha(gf_t value);
    return {value[FIELD_W-2:0], 1'b0} ^ (value[FIELD_W-1] ? FIELD_POLY_LOW : '0);
  endfunction

  // Bit b of a word carries alpha^(power * (127 - b))
  function automatic word_map_t word_map(int unsigned power);
    word_map_t columns;
    gf_t column;
    column = gf_t'(1);
    for (int b = WORD_W - 1; b >= 0; b--) begin
      columns[b] = column;
      for (int unsigned step = 0; step < power; step++) begin
        column = times_alpha(column);
      end
    end
    return columns;
  endfunction

  // Product with a constant factor
  function automatic field_map_t field_map(gf_t factor);
    field_map_t columns;
    gf_t column;
    column = factor;
    for (int unsigned i = 0; i < FIELD_W; i++) begin
      columns[i] = column;
      column = times_alpha(column);
    end
    return columns;
  endfunction

  function automatic field_map_t [ODD_SYNDROMES-1:0] step_maps();
    field_map_t [ODD_SYNDROMES-1:0] maps;
    for (int unsigned s = 0; s < ODD_SYNDROMES; s++) begin
      maps[s] = field_map(alpha_power(WORD_W * (2 * s + 1)));
    end
    return maps;
  endfunction

  function automatic field_map_t [CORRECTABLE-1:0] offset_maps();
    field_map_t [CORRECTABLE-1:0] maps;
    for (int unsigned j = 1; j <= CORRECTABLE; j++) begin
      maps[j-1] = field_map(alpha_inverse_power(WORD_W * j));
    end
    return maps;
  endfunction

  // Offset after a codeword's first word, alpha^j * alpha^(-128j)
  function automatic gf_t [CORRECTABLE-1:0] first_offsets();
    gf_t [CORRECTABLE-1:0] offsets;
    for (int unsigned j = 1; j <= CORRECTABLE; j++) begin
      offsets[j-1] = alpha_inverse_power((WORD_W - 1) * j);
    end
    return offsets;
  endfunction

  localparam field_map_t [ODD_SYNDROMES-1:0] STEP_MAPS = step_maps();
  localparam field_map_t [CORRECTABLE-1:0] OFFSET_MAPS = offset_maps();
  localparam gf_t [CORRECTABLE-1:0] FIRST_OFFSETS = first_offsets();

  function automatic gf_t apply_field_map(gf_t value, field_map_t columns);
    gf_t result;
    result = '0;
    for (int unsigned i = 0; i < FIELD_W; i++) begin
      result ^= columns[i] & {FIELD_W{value[i]}};
    end
    return result;
  endfunction

  function automatic gf_t apply_word_map(word_t word, word_map_t columns);
    gf_t result;
    result = '0;
    for (int unsigned b = 0; b < WORD_W; b++) begin
      result ^= columns[b] & {FIELD_W{word[b]}};
    end
    return result;
  endfunction

  // Input. The port takes a word only when it can go into the buffer in the same cycle, so a
  // word that would close a codeword waits at the port for the spacing and for room for its record.
  logic  held_valid;
  logic  held_ready;
  word_t held_data;
  logic  held_last;

  assign held_valid = cw_in.tvalid;
  assign held_data = cw_in.tdata;
  assign held_last = cw_in.tvalid && cw_in.tlast;
  assign cw_in.tready = rst_n && held_ready;

  logic unused_user;
  assign unused_user = ^cw_in.tuser;

  // Packet framing
  logic [WORD_INDEX_W-1:0] word_count_q;
  logic dropping_q;
  logic [SPACING_W-1:0] spacing_q;
  logic first_word;
  logic single_word;
  logic cut_word;
  logic closing;
  logic discard;
  logic push;

  assign first_word = word_count_q == '0;
  assign single_word = !dropping_q && first_word && held_last;
  assign cut_word = !dropping_q && word_count_q == CUT_INDEX && !held_last;
  assign closing = held_last || word_count_q == CUT_INDEX;
  assign discard = cw_in.tvalid && cw_in.tready && (dropping_q || single_word);

  assign words.valid = cw_in.tvalid && cw_in.tready && !dropping_q && !single_word;
  assign words.data = held_data;
  assign words.last = closing;
  assign push = words.valid && words.ready;
  assign held_ready = dropping_q || (first_word && held_last) ||
      (words.ready && (!closing || (spacing_q == '0 && syndromes.ready)));

  assign events.dec_framing = (discard && single_word) || (push && cut_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count_q <= '0;
      dropping_q <= 1'b0;
      spacing_q <= '0;
    end else begin
      if (push) begin
        word_count_q <= closing ? '0 : word_count_q + 1'b1;
      end

      if (push && cut_word) begin
        dropping_q <= 1'b1;
      end else if (discard && held_last) begin
        dropping_q <= 1'b0;
      end

      if (push && closing) begin
        spacing_q <= SPACING_W'(KEQ_SPACING - 1);
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
    end
  end

  // Word terms, registered ahead of the accumulation
  gf_t [ODD_SYNDROMES-1:0] term_next;

  for (genvar s = 0; s < ODD_SYNDROMES; s++) begin : g_term
    localparam word_map_t WORD_MAP = word_map(2 * s + 1);

    assign term_next[s] = apply_word_map(held_data, WORD_MAP);
  end

  logic term_valid_q;
  gf_t [ODD_SYNDROMES-1:0] term_q;
  logic term_first_q;
  logic term_last_q;
  logic term_framing_q;
  logic [INFO_WORDS_W-1:0] term_info_words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      term_q <= term_next;
      term_first_q <= first_word;
      term_last_q <= closing;
      term_framing_q <= cut_word;
      term_info_words_q <= word_count_q;
    end
  end

  // Accumulation
  gf_t [ODD_SYNDROMES-1:0] syndrome_q;
  gf_t [ODD_SYNDROMES-1:0] syndrome_next;
  gf_t [  CORRECTABLE-1:0] offset_q;
  gf_t [  CORRECTABLE-1:0] offset_next;

  always_comb begin
    for (int unsigned s = 0; s < ODD_SYNDROMES; s++) begin
      syndrome_next[s] = term_q[s] ^
          (term_first_q ? '0 : apply_field_map(syndrome_q[s], STEP_MAPS[s]));
    end
    for (int unsigned j = 0; j < CORRECTABLE; j++) begin
      offset_next[j] = term_first_q ? FIRST_OFFSETS[j] :
          apply_field_map(offset_q[j], OFFSET_MAPS[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      syndrome_q <= syndrome_next;
      offset_q   <= offset_next;
    end
  end

  // Record
  logic record_valid_q;
  logic record_load;
  syndrome_record_t record_q;

  assign record_load = term_valid_q && term_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (record_load) begin
      record_valid_q <= 1'b1;
    end else if (syndromes.ready) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      record_q.framing <= term_framing_q;
      record_q.info_words <= term_info_words_q;
      record_q.syndrome <= syndrome_next;
      record_q.offset <= offset_next;
    end
  end

  assign syndromes.valid = record_valid_q;
  assign syndromes.record = record_q;

  assign busy = !first_word || dropping_q || term_valid_q || record_valid_q;

endmodule
