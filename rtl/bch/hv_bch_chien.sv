// Chien search of the decoder. The first word of a codeword pops its locator record and is tested
// with the record's start values, and the running values C_j then advance by alpha^(128 j) at each
// word read. Four lanes flag the roots of a word in the cycle of its read, and the next cycle
// counts them, masks the word and gives the codeword's outcome with its parity word.
module hv_bch_chien
  import hv_bch_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           hv_bch_locator_if.sink locators,
           hv_bch_search_if.chien search,
           hv_bch_mask_if.chien   masks,
    output logic                  busy
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_POSITIONS = WORD_W / LANES;
  localparam int unsigned LANE_ROOTS_W = $clog2(LANE_POSITIONS + 1);
  localparam int unsigned WORD_ROOTS_W = $clog2(WORD_W + 1);
  localparam int unsigned SUM_W = WORD_ROOTS_W + 1;
  localparam logic [COUNT_W-1:0] ROOTS_LIMIT = '1;

  typedef logic [FIELD_W-1:0][FIELD_W-1:0] constant_rows_t;
  typedef constant_rows_t [CORRECTABLE:0] step_rows_t;

  // Row r: bit r of factor * alpha^i for input bit i
  function automatic constant_rows_t rows_of(gf_t factor);
    constant_rows_t rows;
    gf_t column;
    column = factor;
    for (int unsigned bit_index = 0; bit_index < FIELD_W; bit_index++) begin
      for (int unsigned row = 0; row < FIELD_W; row++) rows[row][bit_index] = column[row];
      column = {column[FIELD_W-2:0], 1'b0} ^ (column[FIELD_W-1] ? FIELD_POLY_LOW : '0);
    end
    return rows;
  endfunction

  function automatic gf_t multiply_rows(gf_t value, constant_rows_t rows);
    gf_t product;
    for (int unsigned row = 0; row < FIELD_W; row++) product[row] = ^(value & rows[row]);
    return product;
  endfunction

  function automatic step_rows_t steps_of();
    step_rows_t steps;
    steps[0] = '0;
    for (int unsigned power = 1; power <= CORRECTABLE; power++) begin
      steps[power] = rows_of(alpha_power(WORD_W * power));
    end
    return steps;
  endfunction

  localparam step_rows_t STEP_ROWS = steps_of();

  // Codeword state
  logic first_q;
  logic [WORD_INDEX_W-1:0] index_q;
  gf_t [CORRECTABLE:0] running_q;
  logic [INFO_WORDS_W-1:0] info_words_q;
  logic [DEGREE_W-1:0] degree_q;
  logic beyond_q;
  logic framing_q;

  // Read stage
  logic read;
  logic first_read;
  gf_t [CORRECTABLE:0] values;
  logic [WORD_INDEX_W-1:0] index;
  logic [INFO_WORDS_W-1:0] info_words;
  logic read_last_info;

  // Count stage
  logic valid_q;
  logic first_word_q;
  logic last_q;
  logic last_info_q;
  word_t data_q;
  logic [WORD_W-1:0] lane_mask;
  logic [LANES-1:0][LANE_ROOTS_W-1:0] lane_roots;
  logic [WORD_ROOTS_W-1:0] word_roots;
  logic [SUM_W-1:0] roots_sum;
  logic [COUNT_W-1:0] roots;
  logic [COUNT_W-1:0] roots_q;
  outcome_t outcome;

  // Handshakes
  assign read = search.valid;
  assign first_read = read && first_q;
  assign locators.ready = first_read;
  assign search.start_ready = locators.valid;

  // Values of the word read: the record's start values on a first word
  assign values = first_q ? locators.record.start : running_q;
  assign index = first_q ? '0 : index_q;
  assign info_words = first_q ? locators.record.info_words : info_words_q;
  assign read_last_info = index == info_words - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      index_q <= '0;
    end else if (read) begin
      first_q <= search.last;
      index_q <= search.last ? '0 : index + 1'b1;
    end
  end

  // Running values, one step of alpha^(128 j) per word. The count and mask stages read the held
  // record fields one cycle after the read, which is safe because the next record is taken no
  // earlier than the cycle after the parity word.
  always_ff @(posedge clk) begin
    if (first_read) begin
      running_q[0] <= values[0];
      info_words_q <= locators.record.info_words;
      degree_q <= locators.record.degree;
      beyond_q <= locators.record.beyond;
      framing_q <= locators.record.framing;
    end
    if (read) begin
      for (int unsigned power = 1; power <= CORRECTABLE; power++) begin
        running_q[power] <= multiply_rows(values[power], STEP_ROWS[power]);
      end
    end
  end

  // Evaluation
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hv_bch_chien_lane #(
        .LANE(lane)
    ) u_lane (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(read),
        .values(values),
        .mask  (lane_mask[lane*LANE_POSITIONS+:LANE_POSITIONS]),
        .roots (lane_roots[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      first_word_q <= first_q;
      last_q <= search.last;
      last_info_q <= read_last_info;
      data_q <= search.data;
    end
  end

  // Roots of the codeword, held at the limit of the count field
  always_comb begin
    word_roots = '0;
    for (int lane = 0; lane < LANES; lane++) word_roots += WORD_ROOTS_W'(lane_roots[lane]);
  end

  assign roots_sum = SUM_W'(word_roots) + SUM_W'(first_word_q ? '0 : roots_q);
  assign roots = roots_sum > SUM_W'(ROOTS_LIMIT) ? ROOTS_LIMIT : roots_sum[COUNT_W-1:0];

  always_ff @(posedge clk) begin
    if (valid_q) roots_q <= roots;
  end

  always_comb begin
    outcome.framing = framing_q;
    outcome.fail = beyond_q || DEGREE_W'(roots) != degree_q || framing_q;
    outcome.count = beyond_q ? '0 : roots;
  end

  // Mask stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      masks.valid <= 1'b0;
      masks.last_info <= 1'b0;
      masks.last <= 1'b0;
      masks.outcome <= '0;
    end else begin
      masks.valid <= valid_q;
      masks.last_info <= valid_q && last_info_q;
      masks.last <= valid_q && last_q;
      masks.outcome <= valid_q && last_q ? outcome : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      masks.data <= data_q;
      masks.mask <= beyond_q ? '0 : lane_mask;
    end
  end

  assign busy = !first_q || valid_q || masks.valid;

endmodule
