// Hard decisions, reliabilities, per-frame syndrome weight and corrected counts at the end of the
// stage chain
//
// We keep the hard decisions of the running frame for HISTORY slots in banks split by slot residue
// mod 4 and by lane part, as in the stage windows. The banking rule puts the three taps of a column
// in different residues, so a bank sees one access per advance and needs a 16-to-1 read select per
// bit, where a flop history would need a 64-to-1 select per tap. Each check slot rotates its taps
// into check order, XORs the columns of every row and adds the unsatisfied checks to the weight of
// its frame. The tap of an absent entry reads zero, like a tap before the frame. Every stage holds
// the record of its own slot's frame, so frames of different profiles follow each other with no
// handover. The reliability of each symbol is its posterior magnitude shifted down by the frame's
// SHIFT and limited to 7, or 7 outright in a frame that a stage skipped, and travels beside the hard
// decision.
module hv_syndrome
  import hv_pkg::*;
#(
    parameter bit STATS_EN = 1,
    parameter bit SOFT_EN  = 1
) (
    input logic                 clk,
    input logic                 rst_n,
          hv_flow_if.follower   flow,
          hv_slot_if.sink       chain_out,
          hv_channel_if.sink    channel,
          hv_decision_if.source decision,
          hv_event_if.source    corrected_events
);

  localparam int unsigned RESIDUES = 4;
  localparam int unsigned RESIDUE_W = 2;
  localparam int unsigned HISTORY = 2 ** $clog2(MAX_MEMORY + 1);
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned HISTORY_WORDS = HISTORY / RESIDUES;
  localparam int unsigned WORD_W = HISTORY_W - RESIDUE_W;
  localparam int unsigned LANE_COUNT_W = $clog2(GROUP_LANES + 1);
  localparam int unsigned SLOT_WEIGHT_W = $clog2(ROWS * GROUP_LANES + 1);
  localparam int unsigned STEPS = 6;

  // Where a tap of one column reads
  typedef struct packed {
    logic in_frame;
    logic current;
    logic [RESIDUE_W-1:0] residue;
  } tap_code_t;

  function automatic logic [LANE_COUNT_W-1:0] count_lanes(logic [GROUP_LANES-1:0] lanes);
    logic [LANE_COUNT_W-1:0] count = '0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      count += LANE_COUNT_W'(lanes[lane]);
    end
    return count;
  endfunction

  // Frame fields past the rotation step. The egress reads no delay or rotation, so they are not
  // carried further.
  function automatic frame_record_t frame_fields(frame_record_t whole);
    frame_record_t fields = whole;
    fields.profile.delay = '0;
    fields.profile.rotation = '0;
    return fields;
  endfunction

  function automatic logic [RELIABILITY_W-1:0] reliability_of(posterior_t posterior,
                                                              logic [SOFT_SHIFT_W-1:0] shift);
    posterior_t magnitude;
    posterior_t scaled;
    magnitude = posterior[POST_W-1] ? -posterior : posterior;
    scaled = magnitude >> shift;
    return |scaled[POST_W-1:RELIABILITY_W] ? RELIABILITY_W'(RELIABILITY_MAX) :
        scaled[RELIABILITY_W-1:0];
  endfunction

  // The check records end at the chain
  logic unused_check;
  assign unused_check = ^chain_out.check;

  // Advance copy
  logic advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= flow.advance_next;
    end
  end

  // Slot pipeline: each advance moves the tag, the ECC flags, the hard decisions and the frame
  // record one step on. Step 1 writes the history and reads the taps, step 2 rotates them, step 3
  // folds the columns, step 4 counts the unsatisfied checks, step 5 sums the slot and step 6 holds
  // the decisions.
  slot_tag_t tag_q[1:STEPS];
  ecc_flags_t ecc_q[1:STEPS-1];
  logic record_valid_q[1:STEPS];
  frame_record_t record_q[1:STEPS];
  logic [SLOT_SYMBOLS-1:0] hard_q[1:STEPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int step = 1; step <= STEPS; step++) begin
        tag_q[step] <= '0;
        record_valid_q[step] <= 1'b0;
      end
      for (int step = 1; step < STEPS; step++) begin
        ecc_q[step] <= '0;
      end
    end else if (advance) begin
      tag_q[1] <= chain_out.tag;
      ecc_q[1] <= chain_out.ecc;
      record_valid_q[1] <= chain_out.record_valid;
      for (int step = 2; step <= STEPS; step++) begin
        tag_q[step] <= tag_q[step-1];
        record_valid_q[step] <= record_valid_q[step-1];
      end
      for (int step = 2; step < STEPS; step++) begin
        ecc_q[step] <= ecc_q[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        hard_q[1][symbol] <= chain_out.posterior[symbol][POST_W-1];
      end
      if (chain_out.record_valid) begin
        record_q[1] <= chain_out.record;
      end
      for (int step = 2; step <= STEPS; step++) begin
        hard_q[step] <= hard_q[step-1];
        if (record_valid_q[step-1]) begin
          record_q[step] <= step == 3 ? frame_fields(record_q[step-1]) : record_q[step-1];
        end
      end
    end
  end

  // Tap codes and the word each residue bank reads for each column
  tap_code_t [ROWS-1:0][MAX_COLUMNS-1:0] tap_code;
  logic [ROWS-1:0][MAX_COLUMNS-1:0][WORD_W-1:0] tap_word;
  logic [RESIDUES-1:0][MAX_COLUMNS-1:0] column_read;
  logic [RESIDUES-1:0][MAX_COLUMNS-1:0][WORD_W-1:0] column_word;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        delay_t delay;
        logic [HISTORY_W-1:0] slot;
        delay = record_q[1].profile.delay[row][column];
        slot = tag_q[1].index[HISTORY_W-1:0] - HISTORY_W'(delay);
        tap_code[row][column].in_frame = tag_q[1].index >= SLOT_INDEX_W'(delay);
        tap_code[row][column].current = delay == '0;
        tap_code[row][column].residue = slot[RESIDUE_W-1:0];
        tap_word[row][column] = slot[HISTORY_W-1:RESIDUE_W];
      end
    end

    // By the banking rule at most one row of a column reads each residue
    for (int residue = 0; residue < RESIDUES; residue++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        column_read[residue][column] = 1'b0;
        column_word[residue][column] = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (tap_code[row][column].in_frame && !tap_code[row][column].current &&
              tap_code[row][column].residue == RESIDUE_W'(residue)) begin
            column_read[residue][column] = 1'b1;
            column_word[residue][column] |= tap_word[row][column];
          end
        end
      end
    end
  end

  logic [RESIDUES-1:0] history_write;

  for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_write
    assign history_write[residue] = advance && tag_q[1].valid &&
        tag_q[1].index[RESIDUE_W-1:0] == RESIDUE_W'(residue);
  end

  // Step 2: tap values and rotation
  tap_code_t [ROWS-1:0][MAX_COLUMNS-1:0] s2_code;
  logic [RESIDUES-1:0][SLOT_SYMBOLS-1:0] bank_data;

  // Presence of every entry of the step 1 frame, loaded with its record
  logic [ROWS-1:0][MAX_COLUMNS-1:0] present_q;

  always_ff @(posedge clk) begin
    if (advance && chain_out.record_valid) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          present_q[row][column] <= entry_present(chain_out.record.profile.rotation[row][column]);
        end
      end
    end
  end

  // An absent entry still reads its bank, and its tap is dropped at this register
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < MAX_COLUMNS; column++) begin
          s2_code[row][column] <= tap_code[row][column];
          s2_code[row][column].in_frame <= tap_code[row][column].in_frame && present_q[row][column];
        end
      end
    end
  end

  // History banks, one per residue and lane part
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] tap_value;

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    for (genvar part = 0; part < GROUP_PARTS; part++) begin : g_part
      localparam int unsigned Low = part_first(group * GROUP_PARTS + part);
      localparam int unsigned Width = part_lanes(part);

      // Column reads and tap codes of this part for each K
      logic [KSELS-1:0][RESIDUES-1:0] read_of;
      logic [KSELS-1:0][RESIDUES-1:0][WORD_W-1:0] word_of;
      tap_code_t [KSELS-1:0][ROWS-1:0] code_of;
      logic [RESIDUES-1:0] part_read;
      logic [RESIDUES-1:0][WORD_W-1:0] part_word;
      tap_code_t [ROWS-1:0] part_code;

      for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
        localparam int unsigned Column = column_of(Low, ksel_e'(kind));

        for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_residue
          assign read_of[kind][residue] = column_read[residue][Column];
          assign word_of[kind][residue] = column_word[residue][Column];
        end

        for (genvar row = 0; row < ROWS; row++) begin : g_code
          assign code_of[kind][row] = s2_code[row][Column];
        end
      end

      assign part_read = read_of[record_q[1].profile.ksel];
      assign part_word = word_of[record_q[1].profile.ksel];
      assign part_code = code_of[record_q[2].profile.ksel];

      for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_bank
        logic read_enable;

        assign read_enable = advance && tag_q[1].valid && part_read[residue];

        hv_ram_1r1w #(
            .DEPTH(HISTORY_WORDS),
            .WIDTH(Width)
        ) history_bank (
            .clk          (clk),
            .rst_n        (rst_n),
            .write_enable (history_write[residue]),
            .write_address(tag_q[1].index[HISTORY_W-1:RESIDUE_W]),
            .write_data   (hard_q[1][Low+:Width]),
            .read_enable  (read_enable),
            .read_address (part_word[residue]),
            .read_data    (bank_data[residue][Low+:Width])
        );
      end

      // A delay-0 tap takes the slot itself, a tap before the frame reads zero
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar lane = Low; lane < Low + Width; lane++) begin : g_lane
          assign tap_value[row][lane] = part_code[row].in_frame &&
              (part_code[row].current ? hard_q[2][lane] : bank_data[part_code[row].residue][lane]);
        end
      end
    end
  end

  // Check order
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] rotated;

  for (genvar row = 0; row < ROWS; row++) begin : g_rotate
    hv_shift_net #(
        .WIDTH  (1),
        .INVERSE(0)
    ) shift_net (
        .ksel     (record_q[2].profile.ksel),
        .rotation (record_q[2].profile.rotation[row]),
        .lanes_in (tap_value[row]),
        .lanes_out(rotated[row])
    );
  end

  // Step 3: column XOR of every check
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] s3_rotated;

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_rotated <= rotated;
    end
  end

  logic [KSELS-1:0][ROWS-1:0][GROUP_LANES-1:0] kind_syndrome;
  logic [ROWS-1:0][GROUP_LANES-1:0] syndrome;

  for (genvar kind = 0; kind < KSELS; kind++) begin : g_fold
    if (ksel_supported(ksel_e'(kind))) begin : g_supported
      localparam int unsigned Columns = columns_of(ksel_e'(kind));
      localparam int unsigned Delta = delta_of(ksel_e'(kind));

      always_comb begin
        kind_syndrome[kind] = '0;
        for (int row = 0; row < ROWS; row++) begin
          for (int column = 0; column < Columns; column++) begin
            kind_syndrome[kind][row][Delta-1:0] ^= s3_rotated[row][column*Delta+:Delta];
          end
        end
      end
    end else begin : g_unsupported
      assign kind_syndrome[kind] = '0;
    end
  end

  assign syndrome = kind_syndrome[record_q[3].profile.ksel];

  // Step 4: unsatisfied checks per row
  logic [ROWS-1:0][GROUP_LANES-1:0] s4_syndrome;

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_syndrome <= syndrome;
    end
  end

  // Step 5: slot weight and frame sum
  logic [ROWS-1:0][LANE_COUNT_W-1:0] s5_row_weight;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int row = 0; row < ROWS; row++) begin
        s5_row_weight[row] <= count_lanes(s4_syndrome[row]);
      end
    end
  end

  logic [SLOT_WEIGHT_W-1:0] slot_weight;

  always_comb begin
    slot_weight = '0;
    for (int row = 0; row < ROWS; row++) begin
      slot_weight += SLOT_WEIGHT_W'(s5_row_weight[row]);
    end
  end

  // Step 6: decisions out. The weight and ECC flag registers sum the frame so far and are complete
  // on the frame's last slot.
  logic [WEIGHT_W-1:0] s6_weight;
  ecc_flags_t s6_ecc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_weight <= '0;
      s6_ecc <= '0;
    end else if (advance && tag_q[5].valid) begin
      s6_weight <= (tag_q[5].first ? '0 : s6_weight) + WEIGHT_W'(slot_weight);
      s6_ecc <= (tag_q[5].first ? '0 : s6_ecc) | ecc_q[5];
    end
  end

  assign decision.tag = tag_q[6];
  assign decision.hard = hard_q[6];
  assign decision.record_valid = record_valid_q[6];
  assign decision.record = record_q[6];
  assign decision.syndrome_weight = s6_weight;
  assign decision.ecc = s6_ecc;

  // Reliabilities, formed on entry with the SHIFT of the entering slot's frame and delayed with the
  // hard decisions. The posteriors of a skipped frame stopped growing in the stage that settled it,
  // so its reliabilities are all raised to the maximum. That happens one step later, because the
  // record select on entry already drives every symbol's shift.
  if (SOFT_EN) begin : g_soft
    logic [SOFT_SHIFT_W-1:0] entering_shift;
    logic entering_skipped;
    logic skipped_q;
    reliability_slot_t reliability_q[1:STEPS];

    assign entering_shift = chain_out.record_valid ? chain_out.record.profile.soft_shift :
        record_q[1].profile.soft_shift;
    assign entering_skipped = chain_out.record_valid ? chain_out.record.skipped != '0 :
        record_q[1].skipped != '0;

    always_ff @(posedge clk) begin
      if (advance) begin
        skipped_q <= entering_skipped;
        for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
          reliability_q[1][symbol] <= reliability_of(chain_out.posterior[symbol], entering_shift);
          reliability_q[2][symbol] <= skipped_q ? RELIABILITY_W'(RELIABILITY_MAX) :
              reliability_q[1][symbol];
        end
        for (int step = 3; step <= STEPS; step++) begin
          reliability_q[step] <= reliability_q[step-1];
        end
      end
    end

    assign decision.reliability = reliability_q[STEPS];
  end else begin : g_no_soft
    assign decision.reliability = '0;
  end

  // Corrected counts
  assign corrected_events.events = '0;

  if (STATS_EN) begin : g_stats
    logic [SLOT_SYMBOLS-1:0] s1_channel;
    logic [SLOT_SYMBOLS-1:0] became_zero;
    logic [SLOT_SYMBOLS-1:0] became_one;

    always_ff @(posedge clk) begin
      if (advance) begin
        s1_channel <= channel.hard;
      end
    end

    assign became_zero = s1_channel & ~hard_q[1];
    assign became_one  = ~s1_channel & hard_q[1];

    // Per lane group, then per slot
    logic [LANE_GROUPS-1:0][LANE_COUNT_W-1:0] s2_ones;
    logic [LANE_GROUPS-1:0][LANE_COUNT_W-1:0] s2_zeros;

    always_ff @(posedge clk) begin
      if (advance) begin
        for (int group = 0; group < LANE_GROUPS; group++) begin
          s2_ones[group]  <= count_lanes(became_zero[group*GROUP_LANES+:GROUP_LANES]);
          s2_zeros[group] <= count_lanes(became_one[group*GROUP_LANES+:GROUP_LANES]);
        end
      end
    end

    logic [COUNT_W-1:0] slot_ones;
    logic [COUNT_W-1:0] slot_zeros;

    always_comb begin
      slot_ones  = '0;
      slot_zeros = '0;
      for (int group = 0; group < LANE_GROUPS; group++) begin
        slot_ones += COUNT_W'(s2_ones[group]);
        slot_zeros += COUNT_W'(s2_zeros[group]);
      end
    end

    // One pulse per counted slot
    logic [COUNT_W-1:0] ones_pulse;
    logic [COUNT_W-1:0] zeros_pulse;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ones_pulse  <= '0;
        zeros_pulse <= '0;
      end else if (advance && tag_q[2].valid) begin
        ones_pulse  <= slot_ones;
        zeros_pulse <= slot_zeros;
      end else begin
        ones_pulse  <= '0;
        zeros_pulse <= '0;
      end
    end

    assign corrected_events.corrected_ones  = ones_pulse;
    assign corrected_events.corrected_zeros = zeros_pulse;

  end else begin : g_no_stats

    logic unused_channel;
    assign unused_channel = ^channel.hard;
    assign corrected_events.corrected_ones = '0;
    assign corrected_events.corrected_zeros = '0;

  end

endmodule
