// Encoder records, sizes and code-format helpers
package hv_enc_pkg;
  import hv_pkg::*;

  localparam int unsigned KSELS = 4;

  // Information beats and the bit accumulator
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_W);
  localparam int unsigned BEAT_INDEX_W = BITS_W - BEAT_SHIFT;
  localparam int unsigned ACCUMULATOR_W = 2 * BEAT_W;
  localparam int unsigned FILL_W = $clog2(ACCUMULATOR_W + 1);

  // Widest column, at K = 6
  localparam int unsigned MAX_DELTA = SLOT_SYMBOLS / 6;

  // Symbol history, one word per slot address
  localparam int unsigned HISTORY_DEPTH = 2 ** $clog2(MAX_MEMORY + 1);
  localparam int unsigned HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);

  // Parity-check matrix of one frame
  typedef struct packed {
    ksel_e ksel;
    delay_t [ROWS-1:0][MAX_COLUMNS-1:0] delay;
    rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] rotation;
  } enc_code_t;

  // Prepared descriptor. last_beat is the index of the packet's last expected beat.
  typedef struct packed {
    logic error;
    logic [TAG_W-1:0] tag;
    logic [FRAME_LEN_W-1:0] length;
    logic [BITS_W-1:0] bits;
    logic [BEAT_INDEX_W-1:0] last_beat;
    enc_code_t code;
  } enc_record_t;

  function automatic bit parity_symbol(int unsigned symbol, ksel_e kind);
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (column_of(symbol, kind) == parity_column(kind, row)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Information index of a symbol, or -1 at a parity symbol or for an unsupported K
  function automatic int information_index(int unsigned symbol, ksel_e kind);
    int unsigned preceding;
    if (!ksel_supported(kind) || parity_symbol(symbol, kind)) return -1;
    preceding = 0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (parity_column(kind, row) < column_of(symbol, kind)) preceding++;
    end
    return int'(symbol - preceding * delta_of(kind));
  endfunction

endpackage
