// Encoder records, sizes and code-format helpers
package hv_enc_pkg;
  import hv_pkg::*;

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

endpackage
