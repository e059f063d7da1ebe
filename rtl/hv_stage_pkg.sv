// Decoder stage pipeline steps and window bank geometry
package hv_stage_pkg;
  import hv_pkg::*;

  // Pipeline steps, in advances after the slot was sampled at the stage input
  localparam int unsigned CN_LATENCY = 2;
  localparam int unsigned STEP_READ = 2;
  localparam int unsigned STEP_ROTATE = 3;
  localparam int unsigned STEP_V2C = 4;
  localparam int unsigned STEP_CHECK = STEP_V2C + CN_LATENCY;
  localparam int unsigned STEP_UPDATE = STEP_CHECK + 1;
  localparam int unsigned STEP_RESTORE = STEP_UPDATE + 1;
  localparam int unsigned STEP_WRITE = STEP_READ + WRITEBACK_DELAY;
  localparam int unsigned STEPS = STEP_WRITE + 1;

  // The window writes the restored posteriors through one bank-select register
  localparam int unsigned STEP_WRITE_TAPS = STEP_WRITE - 3;

  // The exit slot is read with the taps and leaves one step later
  localparam int unsigned EXIT_LATENCY = WINDOW + STEP_ROTATE + 1;

  // Frame record queue
  localparam int unsigned RECORD_INDEX_W = $clog2(RECORD_QUEUE);

  typedef logic [RECORD_INDEX_W-1:0] record_index_t;

  // Window banks
  localparam int unsigned RESIDUES = 4;
  localparam int unsigned RESIDUE_W = 2;
  localparam int unsigned WORD_W = $clog2(WINDOW_WORDS);

  typedef logic [RESIDUE_W-1:0] residue_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [WINDOW_ADDR_W-1:0] slot_address_t;

  // ECC places: a window bank is 4 * part + residue, and the check record is cut into codewords
  // of RECORD_DATA_W bits that each fill one 64-bit column of the record memory's macros
  localparam int unsigned ECC_WINDOW_BANKS = RESIDUES * PARTS;
  localparam int unsigned RECORD_COLUMN_W = 64;
  localparam int unsigned RECORD_DATA_W = 57;
  localparam int unsigned RECORD_CODEWORDS = ($bits(
      check_record_t
  ) + RECORD_DATA_W - 1) / RECORD_DATA_W;
  localparam int unsigned CONTROL_CODEWORDS = 1;

  // Stage gating. A stage's verdict on a frame is registered MARK_STAGE_STEPS advances after the
  // frame's last slot entered it, and the chain delays each stage's mark channel so that a record
  // place sees the mark MARK_DELAY advances (V) after that entry: a stage whose first slot of the
  // frame enters then or later skips it. Stages 0 to STAGES - 2 have a channel; the last stage's
  // verdict would have no stage to skip.
  localparam int unsigned MARK_DELAY = 11;
  localparam int unsigned MARK_STAGE_STEPS = STEP_RESTORE + 1;
  localparam int unsigned MARK_CHAIN_STEPS = MARK_DELAY - MARK_STAGE_STEPS - 1;
  localparam int unsigned MARK_CHANNELS = STAGES - 1;

  typedef mark_t [MARK_CHANNELS-1:0] marks_t;

  function automatic logic mark_matches(marks_t marks, frame_number_t number);
    for (int channel = 0; channel < MARK_CHANNELS; channel++) begin
      if (marks[channel].valid && marks[channel].number == number) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned part_column(int unsigned part, ksel_e kind);
    return column_of(part_first(part), kind);
  endfunction

  // Constant tables, indexed by degree and then by symbol or part
  typedef struct packed {
    logic info;
    logic [INFO_W-1:0] index;
  } info_entry_t;

  typedef logic [KSELS-1:0][SLOT_SYMBOLS-1:0][COLUMN_W-1:0] column_table_t;
  typedef logic [KSELS-1:0][PARTS-1:0][COLUMN_W-1:0] part_column_table_t;
  typedef info_entry_t [KSELS-1:0][SLOT_SYMBOLS-1:0] info_table_t;

  function automatic column_table_t column_table();
    column_table_t table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        table_value[kind][symbol] = COLUMN_W'(column_of(symbol, ksel_e'(kind)));
      end
    end
    return table_value;
  endfunction

  function automatic part_column_table_t part_column_table();
    part_column_table_t table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      for (int part = 0; part < PARTS; part++) begin
        table_value[kind][part] = COLUMN_W'(part_column(part, ksel_e'(kind)));
      end
    end
    return table_value;
  endfunction

  function automatic info_table_t info_table();
    info_table_t table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        int index = info_index(symbol, ksel_e'(kind));
        table_value[kind][symbol].info  = index >= 0;
        table_value[kind][symbol].index = index >= 0 ? INFO_W'(index) : '0;
      end
    end
    return table_value;
  endfunction

endpackage
