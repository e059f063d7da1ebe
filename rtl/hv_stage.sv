// One decoder stage: a layered offset min-sum pass along a window of slots
//
// Each advance one slot enters and check slot x of its frame is processed. Every tap reads its
// slot from the window (the delay-0 tap takes the entering slot), rotates it into check order,
// forms v2c against the old record that came with slot x, runs the check nodes, updates, rotates
// back and writes back WRITEBACK_DELAY advances after the read. The slot at age WINDOW leaves with
// the new record of its own check slot and, when it starts a frame, the frame record, which waits
// in a small queue until that first slot has left and the frame's last write-back is done. With
// ECC the window, the record and the slot's control fields are stored as SECDED codewords, and
// what their reads find travels with the slot and is reported once per advance. A gated frame
// whose record comes in marked as settled is skipped: its taps stay idle, the datapath holds, each
// slot is written once from the entry line and leaves unchanged with a zero record.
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
    output ecc_event_t ecc_event,

    // Stage gating: the mark channels of this and the earlier stages, and this stage's verdict
    input  marks_t marks,
    output mark_t  settled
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
    ecc_flags_t ecc;
    logic skip;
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

  if (STAGE_LATENCY != EXIT_LATENCY || STEP_RESTORE != STEP_WRITE_TAPS + 1) begin : g_step_check
    $error("hv_stage: pipeline steps do not meet STAGE_LATENCY or the window write timing");
  end

  // Advance copies. The rows' input registers load only for a processed check slot, which is the
  // one in step STEP_READ after the coming advance.
  logic advance;
  logic window_advance;
  logic [ROWS-1:0] row_advance;
  logic [ROWS-1:0] row_load;
  logic read_skip_next;
  step_t step_q[STEPS];

  assign read_skip_next = advance ? step_q[STEP_READ-1].skip : step_q[STEP_READ].skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
      window_advance <= 1'b0;
      row_advance <= '0;
      row_load <= '0;
    end else begin
      advance <= advance_next;
      window_advance <= advance_next;
      row_advance <= {ROWS{advance_next}};
      row_load <= {ROWS{advance_next && !read_skip_next}};
    end
  end

  // Frame record queue
  frame_record_t [RECORD_QUEUE-1:0] records;
  record_index_t newest;
  logic record_push;
  logic record_depart;
  logic record_finish;
  logic push_skip;
  logic newest_skip;
  frame_record_t departing_record;
  slot_tag_t exit_tag;

  assign record_push = advance && in_record_valid && in_tag.valid;
  assign record_depart = advance && step_q[STEP_READ].live && exit_tag.valid && exit_tag.first;
  assign record_finish = advance && step_q[STEP_WRITE-1].tag.valid && step_q[STEP_WRITE-1].tag.last;

  hv_record_queue record_queue (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .push(record_push),
      .push_record(in_record),
      .depart(record_depart),
      .finish(record_finish),
      .marks(marks),
      .records(records),
      .newest(newest),
      .push_skip(push_skip),
      .newest_skip(newest_skip),
      .departing_record(departing_record)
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
        in_frame[row][column] = step_q[0].tag.valid && !step_q[0].skip &&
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
  ecc_flags_t window_tap_flags;
  logic [FILL_W-1:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '{default: '0};
      filled <= '0;
    end else if (advance) begin
      step_q[0] <= '0;
      step_q[0].tag <= in_tag;
      step_q[0].marker <= in_record_valid && !in_tag.valid;
      step_q[0].marker_tag <= ECC_EN && !in_record_valid ? '0 : in_record.tag;
      step_q[0].occupied <= 1'b1;
      step_q[0].live <= filled == FILL_W'(WINDOW);
      step_q[0].ecc <= in_ecc;
      step_q[0].skip <= in_tag.valid && (in_record_valid ? push_skip : newest_skip);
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
      step_q[STEP_READ+1].ecc <= step_q[STEP_READ].ecc | window_tap_flags;
    end
  end

  // Slot data and old records. With ECC the exit reads of empty slots count, so an empty slot
  // enters as zeros and takes its marker tag only from a record. The junk it carries may be unknown
  // in a four-state simulation, and so would be the flags of its words.
  posterior_slot_t entering_posterior;
  check_record_t check_q[STEP_READ+1];

  always_ff @(posedge clk) begin
    if (advance) begin
      entering_posterior <= ECC_EN && !in_tag.valid ? '0 : in_posterior;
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
  ecc_flags_t window_exit_flags;
  logic window_corrected;
  logic window_uncorrectable;
  logic [ECC_BANK_W-1:0] window_bank;
  word_t window_word;
  hv_inject_if injection ();

  hv_window_mem #(
      .ECC_EN(ECC_EN)
  ) window (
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
      .write_slot_frame(step_q[STEP_WRITE_TAPS].tag.valid),
      .write_ksel(profile[STEP_WRITE_TAPS].ksel),
      .write_delay(profile[STEP_WRITE_TAPS].delay),
      .write_in_frame(step_q[STEP_WRITE_TAPS].in_frame),
      .write_posterior(restored),
      .exit_live(step_q[STEP_READ].live),
      .tap_flags(window_tap_flags),
      .exit_flags(window_exit_flags),
      .report_corrected(window_corrected),
      .report_uncorrectable(window_uncorrectable),
      .report_bank(window_bank),
      .report_word(window_word),
      .inject_pending(injection.pending && injection.memory == ECC_WINDOW),
      .inject_bank(injection.bank),
      .inject_flip(injection.flip),
      .inject_taken(injection.window_taken),
      .inject_written(injection.window_written)
  );

  // Forced positions of the tap slots, pinned in natural order
  logic [ROWS-1:0][ MAX_COLUMNS-1:0] tap_past;
  logic [ROWS-1:0][ MAX_COLUMNS-1:0] tap_at;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] forced;

  always_ff @(posedge clk) begin
    if (advance && !step_q[STEP_CHECK].skip) begin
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
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] read_negative;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] written_negative;
  rotation_t [ROWS-1:0][MAX_COLUMNS-1:0] update_rotation;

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

    // Check order. A skipped slot's taps read nothing, and the rotator sees zeros.
    hv_shift_net #(
        .WIDTH  (POST_W),
        .INVERSE(1'b0)
    ) rotate (
        .ksel(rotate_fields.ksel),
        .rotation(rotate_fields.rotation),
        .lanes_in(step_q[STEP_READ].skip ? '0 : tap_posterior[row]),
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
      if (row_load[row]) begin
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

    // Hard decisions that the update read and wrote
    always_comb begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        read_negative[row][symbol] = rotated_q[symbol][POST_W-1];
        written_negative[row][symbol] = updated[symbol][POST_W-1];
      end
    end

    assign update_rotation[row] = restore_fields.rotation;
  end

  // Verdict on each processed frame
  hv_settle settle (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .read_negative(read_negative),
      .slot_valid(step_q[STEP_UPDATE].tag.valid),
      .slot_first(step_q[STEP_UPDATE].tag.first),
      .slot_last(step_q[STEP_UPDATE].tag.last),
      .skip(step_q[STEP_UPDATE].skip),
      .number(records[step_q[STEP_UPDATE].record_index].number),
      .ksel(profile[STEP_UPDATE].ksel),
      .in_use(step_q[STEP_UPDATE].in_use),
      .rotation(update_rotation),
      .forced(forced),
      .written_negative(written_negative),
      .settled(settled)
  );

  // A skipped check slot stores a zero record
  check_record_t kept_check;

  assign kept_check = step_q[STEP_CHECK].skip ? '0 : new_check;

  // Check records until exit
  logic exit_marker_flag;
  logic [TAG_W-1:0] exit_marker_tag;
  check_record_t exit_check;
  hv_record_found_if record_found ();

  hv_record_store #(
      .ECC_EN(ECC_EN)
  ) record_store (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .check_occupied(step_q[STEP_CHECK].occupied),
      .check_address(step_q[STEP_CHECK].slot_address),
      .check_tag(step_q[STEP_CHECK].tag),
      .check_marker(step_q[STEP_CHECK].marker),
      .check_marker_tag(step_q[STEP_CHECK].marker_tag),
      .check_ecc(step_q[STEP_CHECK].ecc),
      .check_record(kept_check),
      .code_occupied(step_q[STEP_CHECK+1].occupied),
      .code_address(step_q[STEP_CHECK+1].slot_address),
      .entry_address(entry_address),
      .exit_address(step_q[STEP_READ-1].slot_address),
      .exit_live(step_q[STEP_READ-1].live),
      .record_has_reader(record_has_reader),
      .exit_tag(exit_tag),
      .exit_marker(exit_marker_flag),
      .exit_marker_tag(exit_marker_tag),
      .exit_check(exit_check),
      .inject(injection.record),
      .found(record_found.store)
  );

  // Injection and events
  hv_stage_ecc #(
      .ECC_EN(ECC_EN)
  ) ecc (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .inject_arm(inject_arm),
      .inject(inject),
      .inject_applied(inject_applied),
      .memories(injection.latch),
      .window_exit_flags(window_exit_flags),
      .window_corrected(window_corrected),
      .window_uncorrectable(window_uncorrectable),
      .window_bank(window_bank),
      .window_word(window_word),
      .record_found(record_found.events),
      .exit_live(step_q[STEP_READ].live),
      .report_address(step_q[STEP_READ-1].slot_address),
      .out_ecc(out_ecc),
      .ecc_event(ecc_event)
  );

  // Exit
  logic exit_marker;
  frame_record_t marker_record;

  assign exit_marker = step_q[STEP_READ].live && exit_marker_flag;

  always_comb begin
    marker_record = '0;
    marker_record.error = 1'b1;
    marker_record.tag = exit_marker_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_tag <= '0;
      out_record_valid <= 1'b0;
    end else if (advance) begin
      out_tag <= step_q[STEP_READ].live ? exit_tag : '0;
      out_record_valid <= record_depart || exit_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_posterior <= exit_posterior;
      out_check <= exit_check;
      out_record <= exit_marker ? marker_record : departing_record;
    end
  end

endmodule
