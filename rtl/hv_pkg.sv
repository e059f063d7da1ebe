// Helvellyn-FEC shared parameters, record formats and helper functions
package hv_pkg;

  // Build size
`ifdef HV_LAYOUT
  localparam int unsigned SLOT_SYMBOLS = 48;
  localparam int unsigned LANE_GROUPS = 3;
  localparam int unsigned MAX_MEMORY = 31;
`else
  localparam int unsigned SLOT_SYMBOLS = 144;
  localparam int unsigned LANE_GROUPS = 6;
  localparam int unsigned MAX_MEMORY = 63;
`endif
  localparam int unsigned GROUP_LANES = SLOT_SYMBOLS / LANE_GROUPS;
  localparam int unsigned STAGES = 12;

  // Code format
  localparam int unsigned ROWS = 3;
  localparam int unsigned MAX_COLUMNS = 24;
  localparam int unsigned TABLE_ENTRIES = ROWS * MAX_COLUMNS;
  localparam int unsigned COLUMN_W = 5;
  localparam int unsigned SPACING = 12;
  localparam int unsigned MAX_INFO_BITS = SLOT_SYMBOLS - 3 * (SLOT_SYMBOLS / MAX_COLUMNS);
  localparam int unsigned INFO_W = $clog2(MAX_INFO_BITS + 1);

  // Arithmetic widths
  localparam int unsigned LLR_W = 5;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned MSG_W = MAG_W + 1;
  localparam int unsigned POST_W = 8;
  localparam int unsigned OFFSET_W = 3;
  localparam int signed LLR_MAX = 15;
  localparam int signed POST_MAX = 127;
  localparam int unsigned MAG_MAX = 31;
  localparam int unsigned SOFT_W = 4;
  localparam int unsigned RELIABILITY_W = SOFT_W - 1;
  localparam int unsigned RELIABILITY_MAX = 2 ** RELIABILITY_W - 1;
  localparam int unsigned SOFT_SHIFT_W = 3;
  localparam int unsigned MAX_SOFT_SHIFT = 4;

  // Tables
  localparam int unsigned PROFILES = 8;
  localparam int unsigned PROFILE_W = $clog2(PROFILES);
  localparam int unsigned BANKS = 2;
  localparam int unsigned MOTHER_DELAY_W = 8;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned ROT_W = 5;
  localparam int unsigned MODULUS_W = 7;
  localparam int unsigned MAX_MODULUS = MAX_MEMORY + 1;
  localparam int unsigned PROFILE_WORDS = 32;

  // Frames
  localparam int unsigned MIN_FRAME = 32;
  localparam int unsigned MAX_FRAME = 4096;
  localparam int unsigned FRAME_LEN_W = 13;
  localparam int unsigned SLOT_INDEX_W = 12;
  localparam int unsigned SHORTEN_W = 19;
  localparam int unsigned BITS_W = 19;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned WEIGHT_W = 19;

  // Window and pipeline
  localparam int unsigned WINDOW = 4 * ((MAX_MEMORY + 16) / 4);
  localparam int unsigned WINDOW_WORDS = WINDOW / 4;
  localparam int unsigned WINDOW_ADDR_W = $clog2(WINDOW);
  localparam int unsigned WRITEBACK_DELAY = 8;
  localparam int unsigned RECORD_QUEUE = 4;
  localparam int unsigned STAGE_LATENCY = WINDOW + 4;
  localparam int unsigned INGRESS_LATENCY = 4;
  localparam int unsigned SYNDROME_LATENCY = 6;
  localparam int unsigned EGRESS_LATENCY = 6;
  localparam int unsigned DECODER_LATENCY = INGRESS_LATENCY + STAGES * STAGE_LATENCY
      + SYNDROME_LATENCY + EGRESS_LATENCY;
  localparam int unsigned ENCODER_LATENCY = 4;

  // Streams
  localparam int unsigned DESC_W = 64;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned SOFT_BEAT_W = BEAT_W * SOFT_W;
  localparam int unsigned DEC_USER_W = 48;
  localparam int unsigned ENC_USER_W = TAG_W;
  localparam int unsigned LLR_SLOT_W = SLOT_SYMBOLS * LLR_W;
  localparam int unsigned DESC_FIFO_DEPTH = 8;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned KSELS = 4;

  typedef enum logic [1:0] {
    KSEL_6  = 2'd0,
    KSEL_12 = 2'd1,
    KSEL_18 = 2'd2,
    KSEL_24 = 2'd3
  } ksel_e;

  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [ROT_W-1:0] rotation_t;

  // An absent entry of an irregular profile has the all-ones rotation field
  localparam rotation_t ABSENT_ROTATION = '1;
  typedef logic [POST_W-1:0] posterior_t;
  typedef logic [SLOT_SYMBOLS-1:0][POST_W-1:0] posterior_slot_t;
  typedef logic [SLOT_SYMBOLS-1:0][LLR_W-1:0] llr_slot_t;
  typedef logic [SLOT_SYMBOLS-1:0][RELIABILITY_W-1:0] reliability_slot_t;

  // Compiled profile, delays already reduced modulo M
  typedef struct packed {
    logic gate;
    ksel_e ksel;
    logic [OFFSET_W-1:0] offset;
    logic [SOFT_SHIFT_W-1:0] soft_shift;
    logic [MODULUS_W-1:0] modulus;
    delay_t [ROWS-1:0][MAX_COLUMNS-1:0] delay;
    rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] rotation;
  } profile_t;

  // Descriptor on the decoder and encoder descriptor streams
  typedef struct packed {
    logic [SHORTEN_W-1:0] shorten;
    logic [FRAME_LEN_W-1:0] length;
    logic [12:0] reserved;
    logic [PROFILE_W-1:0] profile;
    logic [TAG_W-1:0] tag;
  } descriptor_t;

  // Queued descriptor with the bank that was active when it was accepted
  typedef struct packed {
    logic [$clog2(BANKS)-1:0] stamp;
    logic [SHORTEN_W-1:0] shorten;
    logic [FRAME_LEN_W-1:0] length;
    logic [PROFILE_W-1:0] profile;
    logic [TAG_W-1:0] tag;
  } stamped_descriptor_t;

  // Stage gating: frames that carry a record into the chain are numbered, and a stage that
  // settles a frame names it on its mark channel for one advance
  localparam int unsigned FRAME_NUMBER_W = 6;
  localparam int unsigned STAGE_COUNT_W = 4;

  typedef logic [FRAME_NUMBER_W-1:0] frame_number_t;
  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;

  typedef struct packed {
    logic valid;
    frame_number_t number;
  } mark_t;

  // Frame record, built from the stamped bank before launch. The scheduler numbers it, a settled
  // frame's record is marked wherever it is, and every stage that skips the frame counts itself.
  typedef struct packed {
    logic error;
    frame_number_t number;
    logic marked;
    stage_count_t skipped;
    logic [TAG_W-1:0] tag;
    logic [FRAME_LEN_W-1:0] length;
    logic [FRAME_LEN_W-1:0] data_slots;
    logic [BITS_W-1:0] bits;
    logic [SLOT_INDEX_W-1:0] forced_slot;
    logic [INFO_W-1:0] forced_info;
    profile_t profile;
  } frame_record_t;

  // Per-slot tag travelling with every advance of the decoder
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic error;
    logic tlast_early;
    logic tlast_missing;
    logic [SLOT_INDEX_W-1:0] index;
  } slot_tag_t;

  // Compressed check record of one check slot
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [COLUMN_W-1:0] position;
    logic parity;
  } check_summary_t;

  typedef struct packed {
    check_summary_t [ROWS-1:0][GROUP_LANES-1:0] summary;
    logic [ROWS-1:0][SLOT_SYMBOLS-1:0] sign;
  } check_record_t;

  // Decoded-frame status on the last output beat
  typedef struct packed {
    stage_count_t stages;
    logic [DEC_USER_W-WEIGHT_W-24-STAGE_COUNT_W-1:0] reserved_high;
    logic [WEIGHT_W-1:0] syndrome_weight;
    logic [1:0] reserved_low;
    logic ecc_uncorrectable;
    logic ecc_corrected;
    logic tlast_missing;
    logic tlast_early;
    logic desc_invalid;
    logic uncorrectable;
    logic [TAG_W-1:0] tag;
  } dec_status_t;

  // Counter and interrupt events
  typedef struct packed {
    logic dec_frame;
    logic dec_uncorrectable;
    logic dec_desc_invalid;
    logic dec_tlast_early;
    logic dec_tlast_missing;
    stage_count_t dec_skipped;
    logic enc_frame;
    logic enc_desc_invalid;
    logic enc_tlast_early;
    logic enc_tlast_missing;
  } event_t;

  localparam int unsigned COUNT_W = $clog2(SLOT_SYMBOLS + 1);

  // Window memory ECC
  localparam int unsigned STAGE_INDEX_W = 4;
  localparam int unsigned ECC_BANK_W = 8;
  localparam int unsigned ECC_ADDRESS_W = WINDOW_ADDR_W;
  localparam int unsigned ECC_BIT_W = 6;

  // What the reads of one slot found, carried with the slot to the egress
  typedef struct packed {
    logic uncorrectable;
    logic corrected;
  } ecc_flags_t;

  typedef enum logic [1:0] {
    ECC_WINDOW  = 2'd0,
    ECC_RECORD  = 2'd1,
    ECC_CONTROL = 2'd2
  } ecc_memory_e;

  // Injection as armed over APB; the register file holds it until a stage applies it
  typedef struct packed {
    logic [STAGE_INDEX_W-1:0] stage;
    ecc_memory_e memory;
    logic [ECC_BANK_W-1:0] bank;
    logic [ECC_BIT_W-1:0] first_bit;
    logic [ECC_BIT_W-1:0] second_bit;
    logic double_flip;
  } ecc_inject_t;

  // One stage's counted reads in one advance, a pulse of one cycle. The place is that of the
  // uncorrectable read the stage would report first, and means nothing without uncorrectable.
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic fatal;
    ecc_memory_e memory;
    logic [ECC_BANK_W-1:0] bank;
    logic [ECC_ADDRESS_W-1:0] address;
  } ecc_event_t;

  function automatic int unsigned columns_of(ksel_e ksel);
    return 6 * (int'(ksel) + 1);
  endfunction

  function automatic int unsigned delta_of(ksel_e ksel);
    return SLOT_SYMBOLS / columns_of(ksel);
  endfunction

  function automatic int unsigned info_bits_of(ksel_e ksel);
    return SLOT_SYMBOLS - 3 * delta_of(ksel);
  endfunction

  // Parity column i is the last column of lane group LANE_GROUPS - 3 + i
  function automatic int unsigned parity_column(ksel_e ksel, int unsigned row);
    return (columns_of(ksel) / LANE_GROUPS) * (LANE_GROUPS - 2 + row) - 1;
  endfunction

  function automatic logic ksel_supported(ksel_e ksel);
    return (SLOT_SYMBOLS % columns_of(ksel)) == 0 && (columns_of(ksel) % LANE_GROUPS) == 0;
  endfunction

  function automatic logic entry_present(rotation_t rotation);
    return rotation != ABSENT_ROTATION;
  endfunction

  // Information bits per slot as a signal-width constant
  function automatic logic [INFO_W-1:0] information_bits(ksel_e ksel);
    case (ksel)
      KSEL_6:  information_bits = INFO_W'(info_bits_of(KSEL_6));
      KSEL_12: information_bits = INFO_W'(info_bits_of(KSEL_12));
      KSEL_18: information_bits = INFO_W'(info_bits_of(KSEL_18));
      default: information_bits = INFO_W'(info_bits_of(KSEL_24));
    endcase
  endfunction

  // Column and check lane of a symbol, or zero for an unsupported K
  function automatic int unsigned column_of(int unsigned symbol, ksel_e kind);
    if (!ksel_supported(kind)) return 0;
    return symbol / delta_of(kind);
  endfunction

  function automatic int unsigned check_of(int unsigned symbol, ksel_e kind);
    if (!ksel_supported(kind)) return 0;
    return symbol % delta_of(kind);
  endfunction

  function automatic bit is_parity_column(int unsigned column, ksel_e kind);
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (column == parity_column(kind, row)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Information index of a symbol, or -1 at a parity symbol or for an unsupported K
  function automatic int info_index(int unsigned symbol, ksel_e kind);
    int unsigned preceding;
    if (!ksel_supported(kind) || is_parity_column(column_of(symbol, kind), kind)) return -1;
    preceding = 0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (parity_column(kind, row) < column_of(symbol, kind)) preceding++;
    end
    return int'(symbol - preceding * delta_of(kind));
  endfunction

  // Lane parts: runs of lanes inside a lane group that stay in one column for every supported K
  function automatic bit part_boundary(int unsigned lane);
    for (int kind = int'(KSEL_6); kind <= int'(KSEL_24); kind++) begin
      if (ksel_supported(ksel_e'(kind)) && lane % delta_of(ksel_e'(kind)) == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned count_group_parts();
    int unsigned count = 0;
    for (int unsigned lane = 0; lane < GROUP_LANES; lane++) begin
      if (part_boundary(lane)) count++;
    end
    return count;
  endfunction

  localparam int unsigned GROUP_PARTS = count_group_parts();
  localparam int unsigned PARTS = LANE_GROUPS * GROUP_PARTS;

  // First lane and width of a part, numbered across the slot
  function automatic int unsigned part_first(int unsigned part);
    int unsigned seen = 0;
    for (int unsigned lane = 0; lane < GROUP_LANES; lane++) begin
      if (part_boundary(lane)) begin
        if (seen == part % GROUP_PARTS) return (part / GROUP_PARTS) * GROUP_LANES + lane;
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned part_lanes(int unsigned part);
    if (part % GROUP_PARTS == GROUP_PARTS - 1) begin
      return (part / GROUP_PARTS + 1) * GROUP_LANES - part_first(part);
    end
    return part_first(part + 1) - part_first(part);
  endfunction

endpackage
