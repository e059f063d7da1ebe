// Constants, records and field arithmetic of the BCH outer codec
package hv_bch_pkg;
  import hv_bch_code_pkg::*;

  // Code
  localparam int unsigned WORD_W = 128;
  localparam int unsigned FIELD_W = 16;
  localparam int unsigned FIELD_ORDER = 65535;
  localparam logic [FIELD_W-1:0] FIELD_POLY_LOW = 16'h002d;
  localparam int unsigned CORRECTABLE = 8;
  localparam int unsigned ODD_SYNDROMES = CORRECTABLE;
  localparam int unsigned SYNDROMES = 2 * CORRECTABLE;
  localparam int unsigned PARITY_W = 128;

  // Codeword length in words: W information words and one parity word
  localparam int unsigned MAX_INFO_WORDS = 255;
  localparam int unsigned MAX_WORDS = MAX_INFO_WORDS + 1;
  localparam int unsigned INFO_WORDS_W = 8;
  localparam int unsigned WORD_INDEX_W = 8;

  // Locator degree from the key equation, up to 2t
  localparam int unsigned DEGREE_W = 5;
  localparam int unsigned COUNT_W = 4;

  // Decoder timing: a word written into the buffer is read BUFFER_DELAY cycles later, and the last
  // words of two codewords are taken at least KEQ_SPACING cycles apart
  localparam int unsigned BUFFER_DELAY = 288;
  localparam int unsigned BUFFER_DEPTH = BUFFER_DELAY + 2;
  localparam int unsigned KEQ_SPACING = 16;
  localparam int unsigned SYNDROME_QUEUE_DEPTH = 2;
  localparam int unsigned LOCATOR_QUEUE_DEPTH = 20;

  // Cycles from a word's read from the buffer to its mask, and from the parity word's cw_in
  // transfer to the msg_out transfer of the codeword's last information word
  localparam int unsigned CHIEN_LATENCY = 2;
  localparam int unsigned DECODER_LATENCY = BUFFER_DELAY + 4;
  localparam int unsigned ENCODER_LATENCY = 1;

  // msg_out tuser on the last beat
  localparam int unsigned USER_W = 6;
  localparam int unsigned USER_COUNT = 0;
  localparam int unsigned USER_FAIL = 4;
  localparam int unsigned USER_FRAMING = 5;

  typedef logic [FIELD_W-1:0] gf_t;
  typedef logic [WORD_W-1:0] word_t;

  // Odd syndromes S1, S3 .. S15 of one codeword, with the offsets alpha^(-j(n-1)), j = 1 .. t, that
  // move the locator's coefficients to the codeword's first bit
  typedef struct packed {
    logic framing;
    logic [INFO_WORDS_W-1:0] info_words;
    gf_t [ODD_SYNDROMES-1:0] syndrome;
    gf_t [CORRECTABLE-1:0] offset;
  } syndrome_record_t;

  // Error locator for Chien search: start[j] = Lambda_j * alpha^(-j(n-1)), start[0] = Lambda_0.
  // beyond is set when the locator degree exceeds t, and degree is then not used.
  typedef struct packed {
    logic framing;
    logic [INFO_WORDS_W-1:0] info_words;
    logic beyond;
    logic [DEGREE_W-1:0] degree;
    gf_t [CORRECTABLE:0] start;
  } locator_record_t;

  // Outcome of a codeword, carried with its last word
  typedef struct packed {
    logic framing;
    logic fail;
    logic [COUNT_W-1:0] count;
  } outcome_t;

  // Registers
  localparam logic [31:0] BCH_ID = 32'h4856_4243;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CONTROL = 12'h00c;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_MESSAGES = 12'h020;
  localparam logic [11:0] REG_CODEWORDS = 12'h024;
  localparam logic [11:0] REG_CORRECTED = 12'h028;
  localparam logic [11:0] REG_FAILED = 12'h02c;
  localparam logic [11:0] REG_FRAMING = 12'h030;

  localparam int unsigned STATUS_ENC_ACTIVE = 0;
  localparam int unsigned STATUS_DEC_ACTIVE = 1;
  localparam int unsigned CONTROL_CLEAR_COUNTERS = 0;

  localparam int unsigned IRQ_SOURCES = 2;
  localparam int unsigned IRQ_FAIL = 0;
  localparam int unsigned IRQ_FRAMING = 1;

  // Field arithmetic over GF(2^16), alpha a root of x^16 + x^5 + x^3 + x^2 + 1. With one operand
  // constant, synthesis reduces gf_multiply to an XOR network.
  function automatic gf_t gf_multiply(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < FIELD_W; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[FIELD_W-2:0], 1'b0} ^ (shifted[FIELD_W-1] ? FIELD_POLY_LOW : '0);
    end
    return product;
  endfunction

  function automatic gf_t gf_square(gf_t a);
    return gf_multiply(a, a);
  endfunction

  // alpha^exponent, by squaring and multiplying
  function automatic gf_t alpha_power(int unsigned exponent);
    gf_t result;
    gf_t base;
    int unsigned remaining;
    result = gf_t'(1);
    base = gf_t'(2);
    remaining = exponent % FIELD_ORDER;
    for (int bit_index = 0; bit_index < FIELD_W; bit_index++) begin
      if (remaining[bit_index]) result = gf_multiply(result, base);
      base = gf_multiply(base, base);
    end
    return result;
  endfunction

  // alpha^(-exponent)
  function automatic gf_t alpha_inverse_power(int unsigned exponent);
    return alpha_power(FIELD_ORDER - exponent % FIELD_ORDER);
  endfunction

endpackage
