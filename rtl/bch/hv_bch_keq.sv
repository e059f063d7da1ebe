// Key-equation unit of the BCH decoder: an inversionless Berlekamp-Massey algorithm in its binary
// form, one iteration per odd syndrome, with the first iteration folded into the load. Each further
// iteration takes two cycles, the discrepancy and then the update, so that no multiply feeds another
// in one cycle. The last cycle reuses the update multipliers to scale the locator by the offsets, and
// a record whose syndromes are all zero goes there at once.
module hv_bch_keq
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hv_bch_syndrome_if.sink syndromes,
    hv_bch_locator_if.source locators,
    output logic busy
);

  // Coefficients of the locator and of the correction polynomial B(x), whose constant term is always
  // zero after the first iteration and whose terms above x^7 only reach beyond x^8. We keep t + 1
  // locator terms only. L stays exact regardless, because the dropped terms are zero while L <= t,
  // and once L > t it can no longer grow in the iterations left.
  localparam int unsigned COEFFICIENTS = CORRECTABLE + 1;
  localparam int unsigned CORRECTION_HIGH = CORRECTABLE - 1;
  // Syndromes still to come, S_(2k+13-m) at position m in iteration k, with the window
  // S_(2k+1) .. S_(2k-7) at the top
  localparam int unsigned SEQUENCE = 2 * CORRECTABLE + 5;
  localparam int FIRST_INDEX = 2 * CORRECTABLE - 1;
  localparam int unsigned WINDOW = SEQUENCE - COEFFICIENTS;
  localparam int unsigned ITERATION_W = $clog2(CORRECTABLE);
  localparam logic [ITERATION_W-1:0] LAST_ITERATION = ITERATION_W'(CORRECTABLE - 1);

  typedef enum logic [1:0] {
    IDLE,
    DISCREPANCY,
    UPDATE,
    LOCATE
  } state_e;

  // alpha^(2i), so that squaring is a fixed XOR network
  function automatic gf_t [FIELD_W-1:0] square_basis();
    gf_t [FIELD_W-1:0] basis;
    for (int i = 0; i < FIELD_W; i++) basis[i] = alpha_power(2 * i);
    return basis;
  endfunction

  localparam gf_t [FIELD_W-1:0] SQUARE_BASIS = square_basis();

  function automatic gf_t square(gf_t a);
    gf_t result;
    result = '0;
    for (int i = 0; i < FIELD_W; i++) if (a[i]) result ^= SQUARE_BASIS[i];
    return result;
  endfunction

  state_e state_q;
  state_e state_d;
  logic [ITERATION_W-1:0] iteration_q;

  logic take;
  logic emit;
  logic zero_syndromes;

  // Engine
  gf_t [SYNDROMES:1] full_syndromes;
  gf_t [SEQUENCE-1:0] sequence_q;
  gf_t [COEFFICIENTS-1:0] locator_q;
  gf_t [CORRECTION_HIGH:1] correction_q;
  gf_t scale_q;
  gf_t discrepancy_q;
  logic [DEGREE_W-1:0] degree_q;
  gf_t [CORRECTABLE-1:0] offset_q;
  logic framing_q;
  logic [INFO_WORDS_W-1:0] info_words_q;

  gf_t [COEFFICIENTS-1:0] discrepancy_terms;
  gf_t discrepancy;
  gf_t [COEFFICIENTS-1:0] scale_operands;
  gf_t [COEFFICIENTS-1:0] scaled;
  gf_t [CORRECTION_HIGH:1] corrections;
  logic lengthen;

  // Output
  logic out_valid_q;
  locator_record_t out_record_q;

  // Handshake
  assign syndromes.ready = state_q == IDLE || (state_q == LOCATE && !out_valid_q);
  assign take = syndromes.valid && syndromes.ready;
  assign emit = state_q == LOCATE && (!out_valid_q || locators.ready);
  assign zero_syndromes = syndromes.record.syndrome == '0;

  always_comb begin
    state_d = state_q;
    case (state_q)
      IDLE: if (take) state_d = zero_syndromes ? LOCATE : DISCREPANCY;
      DISCREPANCY: state_d = UPDATE;
      UPDATE: state_d = iteration_q == LAST_ITERATION ? LOCATE : DISCREPANCY;
      LOCATE: begin
        if (take) state_d = zero_syndromes ? LOCATE : DISCREPANCY;
        else if (emit) state_d = IDLE;
      end
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      iteration_q <= '0;
    end else begin
      state_q <= state_d;
      if (take) iteration_q <= ITERATION_W'(1);
      else if (state_q == UPDATE) iteration_q <= iteration_q + 1'b1;
    end
  end

  // Even syndromes
  always_comb begin
    for (int m = 1; m <= SYNDROMES; m++) begin
      if (m % 2 == 1) full_syndromes[m] = syndromes.record.syndrome[m/2];
      else full_syndromes[m] = square(full_syndromes[m/2]);
    end
  end

  // Discrepancy
  always_comb begin
    discrepancy = '0;
    for (int i = 0; i < COEFFICIENTS; i++) begin
      discrepancy_terms[i] = gf_multiply(locator_q[i], sequence_q[WINDOW+i]);
      discrepancy ^= discrepancy_terms[i];
    end
  end

  // Update multipliers, which take the offsets in the last cycle
  always_comb begin
    for (int i = 0; i < COEFFICIENTS; i++) begin
      scale_operands[i] = state_q == LOCATE && i > 0 ? offset_q[i-1] : scale_q;
      scaled[i] = gf_multiply(locator_q[i], scale_operands[i]);
    end
    for (int i = 1; i <= CORRECTION_HIGH; i++) begin
      corrections[i] = gf_multiply(discrepancy_q, correction_q[i]);
    end
  end

  assign lengthen = discrepancy_q != '0 && degree_q <= DEGREE_W'(iteration_q);

  // The first iteration at the load gives Lambda = 1 + S1 x, and B = x with scale S1 when S1 is
  // nonzero, B = x^2 otherwise
  always_ff @(posedge clk) begin
    if (take) begin
      sequence_q <= '0;
      for (int m = 0; m < FIRST_INDEX; m++) sequence_q[m] <= full_syndromes[FIRST_INDEX-m];
      locator_q <= '0;
      locator_q[0] <= gf_t'(1);
      locator_q[1] <= full_syndromes[1];
      correction_q <= '0;
      if (full_syndromes[1] != '0) begin
        correction_q[1] <= gf_t'(1);
        scale_q <= full_syndromes[1];
        degree_q <= DEGREE_W'(1);
      end else begin
        correction_q[2] <= gf_t'(1);
        scale_q <= gf_t'(1);
        degree_q <= '0;
      end
      offset_q <= syndromes.record.offset;
      framing_q <= syndromes.record.framing;
      info_words_q <= syndromes.record.info_words;
    end else if (state_q == UPDATE) begin
      sequence_q   <= {sequence_q[SEQUENCE-3:0], {2{gf_t'(0)}}};
      locator_q[0] <= scaled[0];
      locator_q[1] <= scaled[1];
      for (int i = 2; i < COEFFICIENTS; i++) locator_q[i] <= scaled[i] ^ corrections[i-1];

      // B(x) becomes x Lambda(x) when the register lengthens, x^2 B(x) otherwise
      if (lengthen) begin
        for (int i = 1; i <= CORRECTION_HIGH; i++) correction_q[i] <= locator_q[i-1];
        scale_q  <= discrepancy_q;
        degree_q <= DEGREE_W'(2 * iteration_q + 1) - degree_q;
      end else begin
        correction_q[1] <= '0;
        correction_q[2] <= '0;
        for (int i = 3; i <= CORRECTION_HIGH; i++) correction_q[i] <= correction_q[i-2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DISCREPANCY) discrepancy_q <= discrepancy;
  end

  // Locator record
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (emit) out_valid_q <= 1'b1;
    else if (locators.ready) out_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_record_q.framing <= framing_q;
      out_record_q.info_words <= info_words_q;
      out_record_q.beyond <= degree_q > DEGREE_W'(CORRECTABLE);
      out_record_q.degree <= degree_q;
      out_record_q.start <= {scaled[COEFFICIENTS-1:1], locator_q[0]};
    end
  end

  assign locators.valid = out_valid_q;
  assign locators.record = out_record_q;
  assign busy = state_q != IDLE || out_valid_q;

endmodule
