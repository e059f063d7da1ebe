// Constants, types and model imports of the top-level testbench
package tb_pkg;
  import hv_pkg::*;

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORRECTED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORRECT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CAPTURE = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_INJECT = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE = 12'h800;
  localparam int unsigned BANK_BYTES = 'h400;
  localparam int unsigned PROFILE_BYTES = 'h80;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4856_4643;
`ifdef HV_LAYOUT
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = 32'h7BFC_1F30;
`else
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = 32'h7FFC_3F90;
`endif
  localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_RESET = 32'h1DE;
  localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_RESET_ECC = 32'hDDE;

  // BUILD bits of the options
  localparam int unsigned BUILD_ENCODER = 20;
  localparam int unsigned BUILD_STATISTICS = 21;
  localparam int unsigned BUILD_SHORTENING = 22;
  localparam int unsigned BUILD_SOFT_OUTPUT = 23;
  localparam int unsigned BUILD_ABSENT_ENTRIES = 28;
  localparam int unsigned BUILD_ECC = 29;
  localparam int unsigned BUILD_GATING = 30;
  localparam int unsigned MAX_WAIT_STATES = 2;
  localparam int unsigned COMMIT_LIMIT = 4096;
  localparam int unsigned REPORT_LIMIT = 40;

  // Soft output: a 4-bit q per decoded bit, SHIFT in CFG bits 22:20 of a profile
  localparam int unsigned SOFT_NIBBLE_W = 4;
  localparam int unsigned SOFT_SHIFT_LSB = 20;
  localparam int unsigned SOFT_SHIFTS = 5;
  localparam int unsigned SOFT_FIFO_DEPTH = 16;

  // CTRL and STATUS fields
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;
  localparam int unsigned CTRL_CLEAR_ECC_CAPTURE = 2;
  localparam int unsigned STATUS_ACTIVE_BANK = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_INACTIVE_LOCKED = 2;
  localparam int unsigned STATUS_COMMIT_ERROR = 3;
  localparam int unsigned STATUS_ECC_FATAL = 4;
  localparam int unsigned STATUS_ERROR_PROFILE = 8;
  localparam int unsigned STATUS_ERROR_RULE = 12;

  // Counters in register order
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNT_DEC_FRAMES = 0;
  localparam int unsigned COUNT_DEC_UNCORRECT = 1;
  localparam int unsigned COUNT_DEC_INVALID = 2;
  localparam int unsigned COUNT_DEC_EARLY = 3;
  localparam int unsigned COUNT_DEC_MISSING = 4;
  localparam int unsigned COUNT_ENC_FRAMES = 5;
  localparam int unsigned COUNT_ENC_INVALID = 6;
  localparam int unsigned COUNT_ENC_EARLY = 7;
  localparam int unsigned COUNT_ENC_MISSING = 8;
  localparam int unsigned COUNT_CORRECTED_ONES = 9;
  localparam int unsigned COUNT_CORRECTED_ZEROS = 10;
  localparam int unsigned COUNT_STAGES_SKIPPED = 11;

  // Interrupt sources
  localparam int unsigned IRQ_SOURCES = 12;
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_COMMIT_FAIL = 1;
  localparam int unsigned IRQ_DEC_INVALID = 2;
  localparam int unsigned IRQ_DEC_EARLY = 3;
  localparam int unsigned IRQ_DEC_MISSING = 4;
  localparam int unsigned IRQ_DEC_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_ENC_INVALID = 6;
  localparam int unsigned IRQ_ENC_EARLY = 7;
  localparam int unsigned IRQ_ENC_MISSING = 8;
  localparam int unsigned IRQ_ECC_CORRECTED = 9;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 10;
  localparam int unsigned IRQ_ECC_FATAL = 11;

  // Frame status bits of window memory ECC on dec_out_tuser
  localparam int unsigned USER_ECC_CORRECTED = 20;
  localparam int unsigned USER_ECC_UNCORRECTABLE = 21;
  localparam int unsigned USER_UNCORRECTABLE = 16;
  localparam logic [DEC_USER_W-1:0] USER_ECC_BITS = DEC_USER_W'(3) << USER_ECC_CORRECTED;
  localparam logic [DEC_USER_W-1:0] USER_SYNDROME = (DEC_USER_W'(1) << USER_UNCORRECTABLE) |
      (DEC_USER_W'('h7_FFFF) << 24);

  // Stage gating: GATE in the CFG word, and STAGES in the frame status
  localparam int unsigned GATE_BIT = 24;
  localparam int unsigned USER_STAGES = 44;
  localparam logic [DEC_USER_W-1:0] USER_STAGES_FIELD = DEC_USER_W'('hF) << USER_STAGES;
  localparam int DECODER_STAGES = 12;

  // Window memory ECC: memories, ECC_INJECT and ECC_CAPTURE fields
  localparam int unsigned MEMORY_WINDOW = 0;
  localparam int unsigned MEMORY_RECORD = 1;
  localparam int unsigned MEMORY_CONTROL = 2;
  localparam int unsigned ECC_STAGES = 12;
  localparam int unsigned INJECT_ARM = 0;
  localparam int unsigned INJECT_DOUBLE = 1;
  localparam int unsigned INJECT_MEMORY = 2;
  localparam int unsigned INJECT_STAGE = 4;
  localparam int unsigned INJECT_BANK = 8;
  localparam int unsigned INJECT_BIT0 = 16;
  localparam int unsigned INJECT_BIT1 = 24;
  localparam logic [APB_DATA_W-1:0] INJECT_FIELDS = 32'h3F3F_FFFF;
  localparam int unsigned CAPTURE_VALID = 0;
  localparam int unsigned CAPTURE_MEMORY = 1;
  localparam int unsigned CAPTURE_STAGE = 4;
  localparam int unsigned CAPTURE_BANK = 8;
  localparam int unsigned CAPTURE_ADDRESS = 16;
  localparam int unsigned RECORD_DATA_BITS = 57;
  localparam int unsigned CONTROL_DATA_BITS = 37;
  localparam int unsigned POSTERIOR_BITS = 8;

  // Window parts of a lane group: first lane and lanes, the same in every group
`ifdef HV_LAYOUT
  localparam int unsigned ECC_GROUPS = 3;
  localparam int unsigned ECC_GROUP_PARTS = 8;
  localparam int unsigned ECC_RECORD_WORDS = 16;
  localparam int unsigned PART_FIRST_LANE[ECC_GROUP_PARTS] = '{0, 2, 4, 6, 8, 10, 12, 14};
  localparam int unsigned PART_LANES[ECC_GROUP_PARTS] = '{2, 2, 2, 2, 2, 2, 2, 2};
`else
  localparam int unsigned ECC_GROUPS = 6;
  localparam int unsigned ECC_GROUP_PARTS = 6;
  localparam int unsigned ECC_RECORD_WORDS = 28;
  localparam int unsigned PART_FIRST_LANE[ECC_GROUP_PARTS] = '{0, 6, 8, 12, 16, 18};
  localparam int unsigned PART_LANES[ECC_GROUP_PARTS] = '{6, 2, 4, 4, 2, 6};
`endif
  localparam int unsigned ECC_PARTS = ECC_GROUPS * ECC_GROUP_PARTS;
  localparam int unsigned ECC_WINDOW_BANKS = 4 * ECC_PARTS;

  // Job flags from the model side
  localparam int unsigned FLAG_VALID = 1;
  localparam int unsigned FLAG_EARLY = 2;
  localparam int unsigned FLAG_MISSING = 4;
  localparam int unsigned FLAG_UNCORRECTABLE = 8;
  localparam int unsigned FLAG_EXACT = 16;

  typedef enum int {
    SOURCE_RANDOM  = 0,
    SOURCE_ZERO    = 1,
    SOURCE_ENCODER = 2
  } source_e;

  typedef enum int {
    CHANNEL_NOISELESS = 0,
    CHANNEL_AWGN      = 1,
    CHANNEL_FULL      = 2,
    CHANNEL_GARBAGE   = 3
  } channel_e;

  typedef enum int {
    SHAPE_NORMAL  = 0,
    SHAPE_EARLY   = 1,
    SHAPE_MISSING = 2,
    SHAPE_ANY     = 3
  } shape_e;

  // Frame sizes that the random generators draw
  typedef enum int {
    SIZE_TAIL_ONLY = 0,
    SIZE_ONE_BEAT  = 1,
    SIZE_BEATS     = 2,
    SIZE_LONG      = 3
  } size_e;

  // Reference model and stimulus data
  import "DPI-C" function void tb_model_init(input int layout);
  import "DPI-C" function int tb_images_load(input string list_path);
  import "DPI-C" function int tb_images();
  import "DPI-C" function string tb_image_name(input int image);
  import "DPI-C" function int unsigned tb_image_word(
    input int image,
    input int word
  );
  import "DPI-C" function int tb_image_rule(input int image);
  import "DPI-C" function int tb_image_enabled(input int image);
  import "DPI-C" function int tb_image_violate(
    input int image,
    input int rule,
    input longint unsigned seed
  );
  import "DPI-C" function int tb_image_rotation_above(
    input int image,
    input longint unsigned seed
  );
  import "DPI-C" function int tb_image_thin(
    input int image,
    input longint unsigned seed
  );
  import "DPI-C" function int tb_image_absent(input int image);
  import "DPI-C" function int tb_image_reoffset(input int image);
  import "DPI-C" function int tb_image_degree(
    input int image,
    input int select
  );
  import "DPI-C" function int tb_image_reshift(
    input int image,
    input int shift
  );
  import "DPI-C" function int tb_image_shift_chosen(input int image);
  import "DPI-C" function int tb_image_regate(
    input int image,
    input int gate
  );
  import "DPI-C" function int tb_image_gate(input int image);
  import "DPI-C" function int tb_image_far(input int image);
  import "DPI-C" function int tb_image_nearest(
    input int image,
    input int column
  );
  import "DPI-C" function int tb_image_leave_nearest(
    input int image,
    input int column
  );
  import "DPI-C" function void tb_model_shortening(input int enabled);

  import "DPI-C" function void tb_table_write(
    input int bank,
    input int profile,
    input int word,
    input int unsigned value,
    input int strobe
  );
  import "DPI-C" function int unsigned tb_table_word(
    input int bank,
    input int profile,
    input int word
  );
  import "DPI-C" function void tb_table_reset();
  import "DPI-C" function int tb_table_check(
    input  int bank,
    output int error_profile
  );
  import "DPI-C" function void tb_table_commit(input int bank);
  import "DPI-C" function int tb_table_stable(
    input int bank,
    input int active_bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_enabled(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_absent(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_memory(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_columns(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_shift(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_profile_gate(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_stage_spacing();
  import "DPI-C" function int tb_mark_delay();
  import "DPI-C" function int tb_profile_info_bits(
    input int bank,
    input int profile
  );
  import "DPI-C" function int tb_frame_bits(
    input int bank,
    input int profile,
    input int length,
    input int shorten
  );

  import "DPI-C" function int tb_dec_new(
    input int bank,
    input int profile,
    input int tag,
    input int length,
    input int shorten
  );
  import "DPI-C" function void tb_dec_source(
    input int id,
    input int source,
    input longint unsigned seed,
    input int encoder_id
  );
  import "DPI-C" function void tb_dec_channel(
    input int id,
    input int channel,
    input real ebn0,
    input longint unsigned seed
  );
  import "DPI-C" function void tb_dec_flip_check(
    input int id,
    input int row,
    input int slot,
    input int lane
  );
  import "DPI-C" function void tb_dec_flip_symbol(
    input int id,
    input int slot,
    input int symbol
  );
  import "DPI-C" function void tb_dec_forced_garbage(
    input int id,
    input longint unsigned seed
  );
  import "DPI-C" function void tb_dec_packet(
    input int id,
    input int shape,
    input int arg,
    input longint unsigned seed
  );
  import "DPI-C" function void tb_dec_copy(
    input int id,
    input int from
  );
  import "DPI-C" function int tb_dec_code_syndrome(input int id);
  import "DPI-C" function int tb_dec_finish(input int id);
  import "DPI-C" function int tb_dec_slots(input int id);
  import "DPI-C" function int tb_dec_last_slot(input int id);
  import "DPI-C" function int tb_dec_flags(input int id);
  import "DPI-C" function int tb_dec_user_bits(input int id);
  import "DPI-C" function int tb_dec_info_bits(input int id);
  import "DPI-C" function int tb_dec_stages(input int id);
  import "DPI-C" function int tb_dec_settled(input int id);
  import "DPI-C" function int tb_dec_settle_probe(
    input int id,
    input int limit
  );
  import "DPI-C" function int tb_dec_soft_saturated(input int id);
  import "DPI-C" function longint tb_dec_corrected(
    input int id,
    input int zeros
  );
  import "DPI-C" function void tb_dec_slot(
    input int id,
    input int slot,
    output bit [LLR_SLOT_W-1:0] data,
    output bit last
  );
  import "DPI-C" function void tb_dec_beat(
    input int id,
    input int beat,
    output bit [BEAT_W-1:0] expected,
    output bit [BEAT_W-1:0] source
  );
  import "DPI-C" function void tb_dec_soft_beat(
    input int id,
    input int beat,
    output bit [SOFT_BEAT_W-1:0] expected
  );
  import "DPI-C" function int tb_dec_shift(input int id);
  import "DPI-C" function void tb_dec_user(
    input int id,
    output bit [DEC_USER_W-1:0] user
  );
  import "DPI-C" function void tb_dec_free(input int id);

  import "DPI-C" function int tb_enc_new(
    input int bank,
    input int profile,
    input int tag,
    input int length,
    input int shorten
  );
  import "DPI-C" function void tb_enc_packet(
    input int id,
    input int shape,
    input int arg,
    input int ones,
    input longint unsigned seed
  );
  import "DPI-C" function int tb_enc_finish(input int id);
  import "DPI-C" function int tb_enc_beats(input int id);
  import "DPI-C" function int tb_enc_flags(input int id);
  import "DPI-C" function int tb_enc_data_slots(input int id);
  import "DPI-C" function int tb_enc_user_bits(input int id);
  import "DPI-C" function int tb_enc_info_bits(input int id);
  import "DPI-C" function void tb_enc_beat(
    input int id,
    input int beat,
    output bit [BEAT_W-1:0] data,
    output bit last
  );
  import "DPI-C" function void tb_enc_slot(
    input int id,
    input int slot,
    output bit [SLOT_SYMBOLS-1:0] data
  );
  import "DPI-C" function void tb_enc_observe(
    input int id,
    input int slot,
    input bit [SLOT_SYMBOLS-1:0] data
  );
  import "DPI-C" function int tb_enc_syndrome(input int id);
  import "DPI-C" function void tb_enc_free(input int id);

  // Stage switching that the watch modules have counted
  import "DPI-C" function longint unsigned tb_switching(input int gate);
  import "DPI-C" function void tb_switching_clear();

  // Injections taken and stops that the watch modules have reported
  import "DPI-C" function void tb_ecc_watch_clear();
  import "DPI-C" function int tb_ecc_taken(
    output int window,
    output int entry,
    output int valid,
    output int last,
    output int index
  );
  import "DPI-C" function int tb_ecc_stopped(
    input  int step,
    output int valid,
    output int last,
    output int index
  );
  import "DPI-C" function int tb_ecc_stop_claims(input int bank);

  // Text padded with spaces to a table column
  function automatic string pad(string text, int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  // Failed testbench assertions in tb_top
  int assertion_failures = 0;

endpackage
