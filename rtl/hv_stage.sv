// One decoder stage: a layered offset min-sum pass along a window of slots
//
// Each advance one slot enters and check slot x of its frame is processed. Every tap reads its
// slot from the window (the delay-0 tap takes the entering slot), rotates it into check order,
// forms v2c against the old record that came with slot x, runs the check nodes, updates, rotates
// back and writes back WRITEBACK_DELAY advances after the read. The slot at age WINDOW leaves with
// the new record of its own check slot and, when it starts a frame, the frame record, which waits
// in a small queue until that first slot has left and the frame's last write-back is done.
module hv_stage
  import hv_pkg::*;
  import hv_stage_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic advance_next,

    // Entering slot
    input slot_tag_t in_tag,
    input posterior_slot_t in_posterior,
    input check_record_t in_check,
    input logic in_record_valid,
    input frame_record_t in_record,

    // Leaving slot
    output slot_tag_t out_tag,
    output posterior_slot_t out_posterior,
    output check_record_t out_check,
    output logic out_record_valid,
    output frame_record_t out_record,

    // What the reads of the slot found, in this stage and the ones before
    input  ecc_flags_t in_ecc,
    output ecc_flags_t out_ecc,

    // ECC control: the last stage's record data has no reader
    input logic record_has_reader,
    input logic inject_arm,
    input ecc_inject_t inject,
    output logic inject_applied,
    output ecc_event_t ecc_event
);

  localparam int unsigned FILL_W = WINDOW_ADDR_W + 1;
  localparam int unsigned DISTANCE_W = SLOT_INDEX_W + 1;
  localparam logic [POST_W-1:0] POST_LIMIT = POST_W'(POST_MAX);

  typedef logic signed [DISTANCE_W-1:0] distance_t;

  // Control of one slot along the pipeline
  typedef struct packed {
    slot_tag_t tag;
    logic marker;
    logic [TAG_W-1:0] marker_tag;
    logic occupied;
    logic live;
    record_index_t record_index;
    slot_address_t slot_address;
    logic [ROWS-1:0][MAX_COLUMNS-1:0] in_frame;
    logic [ROWS-1:0][MAX_COLUMNS-1:0] in_use;
    distance_t forced_distance;
  } step_t;

  // Frame record fields of one row's rotation steps
  typedef struct packed {
    ksel_e ksel;
    logic [OFFSET_W-1:0] offset;
    rotation_t [MAX_COLUMNS-1:0] rotation;
  } rotate_fields_t;

  typedef struct packed {
    ksel_e ksel;
    rotation_t [MAX_COLUMNS-1:0] rotation;
  } restore_fields_t;

  // What leaves with a slot, stored at its address until it exits
  typedef struct packed {
    slot_tag_t tag;
    logic marker;
    logic [TAG_W-1:0] marker_tag;
    check_record_t check;
  } exit_word_t;

  if (STAGE_LATENCY != EXIT_LATENCY || STEP_RESTORE != STEP_WRITE_TAPS + 1) begin : g_step_check
    $error("hv_stage: pipeline steps do not meet STAGE_LATENCY or the window write timing");
  end

  // Advance copies
  logic advance;
  logic window_advance;
  logic [ROWS-1:0] row_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
      window_advance <= 1'b0;
      row_advance <= '0;
    end else begin
      advance <= advance_next;
      window_advance <= advance_next;
      row_advance <= {ROWS{advance_next}};
    end
  end

  // Frame record queue
  step_t step_q[STEPS];
  frame_record_t [RECORD_QUEUE-1:0] records;
  record_index_t newest;
  record_index_t departing;
  logic record_push;
  logic record_depart;
  logic record_finish;
  exit_word_t exit_word;

  assign record_push = advance && in_record_valid && in_tag.valid;
  assign record_depart = advance && step_q[STEP_READ].live && exit_word.tag.valid &&
      exit_word.tag.first;
  assign record_finish = advance && step_q[STEP_WRITE-1].tag.valid && step_q[STEP_WRITE-1].tag.last;

  hv_record_queue record_queue (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .push(record_push),
      .push_record(in_record),
      .depart(record_depart),
      .finish(record_finish),
      .records(records),
      .newest(newest),
      .departing(departing)
  );

  // Profile of the check slot in each step
  profile_t profile[STEPS];

  always_comb begin
    profile[0] = records[newest].profile;
    for (int step = 1; step < STEPS; step++) begin
      profile[step] = records[step_q[step].record_index].profile;
    end
  end

  // Taps inside the frame, edges in use and forced-slot distance of the entering check slot
  logic [ROWS-1:0][MAX_COLUMNS-1:0] in_frame;
  logic [ROWS-1:0][MAX_COLUMNS-1:0] in_use;
  distance_t forced_distance;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        in_frame[row][column] = step_q[0].tag.valid &&
            step_q[0].tag.index >= SLOT_INDEX_W'(profile[0].delay[row][column]);
      end
    end
  end

  // An absent edge drops out of the arithmetic only. The window still takes in_frame, so its tap
  // reads and writes back its words as a present one would. The entries of the newest record are
  // decoded as it is pushed, because the record queue's newest select already has a large load.
  logic [ROWS-1:0][MAX_COLUMNS-1:0] newest_present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_present <= '0;
    end else if (record_push) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          newest_present[row][column] <= entry_present(in_record.profile.rotation[row][column]);
        end
      end
    end
  end

  assign in_use = in_frame & newest_present;

  assign forced_distance = distance_t'(step_q[0].tag.index) -
      distance_t'(records[newest].forced_slot);

  // Control pipeline. Steps hold no slot after reset until the first slots reach them.
  slot_address_t entry_address;
  logic [FILL_W-1:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '{default: '0};
      filled <= '0;
    end else if (advance) begin
      step_q[0] <= '0;
      step_q[0].tag <= in_tag;
      step_q[0].marker <= in_record_valid && !in_tag.valid;
      step_q[0].marker_tag <= in_record.tag;
      step_q[0].occupied <= 1'b1;
      step_q[0].live <= filled == FILL_W'(WINDOW);
      if (filled != FILL_W'(WINDOW)) begin
        filled <= filled + 1'b1;
      end

      step_q[1] <= step_q[0];
      step_q[1].record_index <= newest;
      step_q[1].slot_address <= entry_address;
      step_q[1].in_frame <= in_frame;
      step_q[1].in_use <= in_use;
      step_q[1].forced_distance <= forced_distance;
      for (int step = 2; step < STEPS; step++) begin
        step_q[step] <= step_q[step-1];
      end
    end
  end

  // Slot data and old records
  posterior_slot_t entering_posterior;
  check_record_t check_q[STEP_READ+1];

  always_ff @(posedge clk) begin
    if (advance) begin
      entering_posterior <= in_posterior;
      check_q[0] <= in_check;
      for (int step = 1; step <= STEP_READ; step++) begin
        check_q[step] <= check_q[step-1];
      end
    end
  end

  // Window
  posterior_slot_t [ROWS-1:0] tap_posterior;
  posterior_slot_t exit_posterior;
  posterior_slot_t [ROWS-1:0] restored;

  hv_window_mem window (
      .clk(clk),
      .rst_n(rst_n),
      .advance(window_advance),
      .entry_posterior(entering_posterior),
      .entry_address(entry_address),
      .read_slot_valid(step_q[0].occupied),
      .read_ksel(profile[0].ksel),
      .read_delay(profile[0].delay),
      .read_in_frame(in_frame),
      .tap_posterior(tap_posterior),
      .exit_posterior(exit_posterior),
      .write_slot_valid(step_q[STEP_WRITE_TAPS].occupied),
      .write_ksel(profile[STEP_WRITE_TAPS].ksel),
      .write_delay(profile[STEP_WRITE_TAPS].delay),
      .write_in_frame(step_q[STEP_WRITE_TAPS].in_frame),
      .write_posterior(restored)
  );

  // Forced positions of the tap slots, pinned in natural order
  logic [ROWS-1:0][ MAX_COLUMNS-1:0] tap_past;
  logic [ROWS-1:0][ MAX_COLUMNS-1:0] tap_at;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] forced;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          distance_t delay;
          delay = distance_t'(profile[STEP_CHECK].delay[row][column]);
          tap_past[row][column] <= step_q[STEP_CHECK].forced_distance > delay;
          tap_at[row][column]   <= step_q[STEP_CHECK].forced_distance == delay;
        end
      end
    end
  end

  ksel_e forced_ksel;
  logic [INFO_W-1:0] forced_info;

  always_ff @(posedge clk) begin
    if (advance) begin
      forced_ksel <= profile[STEP_UPDATE-1].ksel;
      forced_info <= records[step_q[STEP_UPDATE-1].record_index].forced_info;
    end
  end

  hv_forced_mask forced_mask (
      .ksel(forced_ksel),
      .forced_info(forced_info),
      .past(tap_past),
      .at(tap_at),
      .forced(forced)
  );

  // Rows
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0][MSG_W-1:0] c2v_new;
  check_record_t new_check;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    rotate_fields_t rotate_fields;
    restore_fields_t restore_fields;
    posterior_slot_t rotated;
    posterior_slot_t rotated_q;
    logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] c2v_old;
    logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] c2v_old_q;
    logic [SLOT_SYMBOLS-1:0][MSG_W-1:0] v2c;
    posterior_slot_t updated;
    posterior_slot_t restoring;

    // The rotations take their fields from registers of their own, off the record queue's select
    always_ff @(posedge clk) begin
      if (row_advance[row]) begin
        rotate_fields <= '{
            ksel: profile[STEP_READ-1].ksel,
            offset: profile[STEP_READ-1].offset,
            rotation: profile[STEP_READ-1].rotation[row]
        };
        restore_fields <= '{
            ksel: profile[STEP_UPDATE-1].ksel,
            rotation: profile[STEP_UPDATE-1].rotation[row]
        };
      end
    end

    // Check order
    hv_shift_net #(
        .WIDTH  (POST_W),
        .INVERSE(1'b0)
    ) rotate (
        .ksel(rotate_fields.ksel),
        .rotation(rotate_fields.rotation),
        .lanes_in(tap_posterior[row]),
        .lanes_out(rotated)
    );

    hv_check_expand expand_old (
        .ksel(rotate_fields.ksel),
        .offset(rotate_fields.offset),
        .in_use(step_q[STEP_READ].in_use[row]),
        .summary(check_q[STEP_READ].summary[row]),
        .sign(check_q[STEP_READ].sign[row]),
        .c2v(c2v_old)
    );

    always_ff @(posedge clk) begin
      if (row_advance[row]) begin
        rotated_q <= rotated;
        c2v_old_q <= c2v_old;
      end
    end

    // Variable and check nodes
    hv_vn_update vn_update (
        .clk(clk),
        .rst_n(rst_n),
        .advance(row_advance[row]),
        .ksel(profile[STEP_ROTATE].ksel),
        .in_use(step_q[STEP_ROTATE].in_use[row]),
        .posterior(rotated_q),
        .c2v_old(c2v_old_q),
        .v2c(v2c),
        .c2v_new(c2v_new[row]),
        .updated(updated)
    );

    hv_cn_array cn_array (
        .clk(clk),
        .rst_n(rst_n),
        .advance(row_advance[row]),
        .ksel(profile[STEP_V2C].ksel),
        .offset(profile[STEP_V2C].offset),
        .in_use(step_q[STEP_V2C].in_use[row]),
        .v2c(v2c),
        .summary(new_check.summary[row]),
        .sign(new_check.sign[row]),
        .c2v(c2v_new[row])
    );

    // Natural order
    hv_shift_net #(
        .WIDTH  (POST_W),
        .INVERSE(1'b1)
    ) restore (
        .ksel(restore_fields.ksel),
        .rotation(restore_fields.rotation),
        .lanes_in(updated),
        .lanes_out(restoring)
    );

    always_ff @(posedge clk) begin
      if (row_advance[row]) begin
        for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
          restored[row][symbol] <= forced[row][symbol] ? POST_LIMIT : restoring[symbol];
        end
      end
    end
  end

  // Check records until exit
  exit_word_t entry_word;

  assign entry_word = '{
          tag: step_q[STEP_CHECK].tag,
          marker: step_q[STEP_CHECK].marker,
          marker_tag: step_q[STEP_CHECK].marker_tag,
          check: new_check
      };

  hv_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH($bits(exit_word_t))
  ) record_memory (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(advance && step_q[STEP_CHECK].occupied),
      .write_address(step_q[STEP_CHECK].slot_address),
      .write_data(entry_word),
      .read_enable(advance),
      .read_address(step_q[STEP_READ-1].slot_address),
      .read_data(exit_word)
  );

  // ECC, not built yet
  logic unused_ecc;

  assign unused_ecc = ^{ECC_EN, in_ecc, record_has_reader, inject_arm, inject};
  assign out_ecc = '0;
  assign inject_applied = 1'b0;
  assign ecc_event = '0;

  // Exit
  logic exit_marker;
  frame_record_t marker_record;

  assign exit_marker = step_q[STEP_READ].live && exit_word.marker;

  always_comb begin
    marker_record = '0;
    marker_record.error = 1'b1;
    marker_record.tag = exit_word.marker_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_tag <= '0;
      out_record_valid <= 1'b0;
    end else if (advance) begin
      out_tag <= step_q[STEP_READ].live ? exit_word.tag : '0;
      out_record_valid <= record_depart || exit_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_posterior <= exit_posterior;
      out_check <= exit_word.check;
      out_record <= exit_marker ? marker_record : records[departing];
    end
  end

endmodule
