// Hard decisions, per-frame syndrome weight and corrected counts at the end of the stage chain
//
// We keep the hard decisions of the running frame for HISTORY slots in banks split by slot residue
// mod 4 and by lane part, as in the stage windows. The banking rule puts the three taps of a column
// in different residues, so a bank sees one access per advance and needs a 16-to-1 read select per
// bit, where a flop history would need a 64-to-1 select per tap. Each check slot rotates its taps
// into check order, XORs the columns of every row and adds the unsatisfied checks to the weight of
// its frame. Every stage holds the record of its own slot's frame, so frames of different profiles
// follow each other with no handover.
module hv_syndrome
  import hv_pkg::*;
#(
    parameter bit STATS_EN = 1
) (
    input logic                 clk,
    input logic                 rst_n,
          hv_flow_if.follower   flow,
          hv_slot_if.sink       chain_out,
          hv_channel_if.sink    channel,
          hv_decision_if.source decision,
          hv_event_if.source    corrected_events
);

  localparam int unsigned KSELS = 4;
  localparam int unsigned RESIDUES = 4;
  localparam int unsigned RESIDUE_W = 2;
  localparam int unsigned HISTORY = 2 ** $clog2(MAX_MEMORY + 1);
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned HISTORY_WORDS = HISTORY / RESIDUES;
  localparam int unsigned WORD_W = HISTORY_W - RESIDUE_W;
  localparam int unsigned CHECK_COUNT_W = $clog2(GROUP_LANES + 1);
  localparam int unsigned SLOT_WEIGHT_W = $clog2(ROWS * GROUP_LANES + 1);

  // Where a tap of one column reads
  typedef struct packed {
    logic in_frame;
    logic current;
    logic [RESIDUE_W-1:0] residue;
  } tap_code_t;

  function automatic logic [CHECK_COUNT_W-1:0] count_checks(logic [GROUP_LANES-1:0] checks);
    logic [CHECK_COUNT_W-1:0] count = '0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      count += CHECK_COUNT_W'(checks[lane]);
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

  // Stage 1: hard decisions, history write and tap reads
  slot_tag_t s1_tag;
  logic s1_record_valid;
  frame_record_t s1_record;
  logic [SLOT_SYMBOLS-1:0] s1_hard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_tag <= '0;
      s1_record_valid <= 1'b0;
    end else if (advance) begin
      s1_tag <= chain_out.tag;
      s1_record_valid <= chain_out.record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        s1_hard[symbol] <= chain_out.posterior[symbol][POST_W-1];
      end
      if (chain_out.record_valid) begin
        s1_record <= chain_out.record;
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
        delay = s1_record.profile.delay[row][column];
        slot = s1_tag.index[HISTORY_W-1:0] - HISTORY_W'(delay);
        tap_code[row][column].in_frame = s1_tag.index >= SLOT_INDEX_W'(delay);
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
    assign history_write[residue] = advance && s1_tag.valid &&
        s1_tag.index[RESIDUE_W-1:0] == RESIDUE_W'(residue);
  end

  // Stage 2: tap values and rotation
  slot_tag_t s2_tag;
  logic s2_record_valid;
  frame_record_t s2_record;
  logic [SLOT_SYMBOLS-1:0] s2_hard;
  tap_code_t [ROWS-1:0][MAX_COLUMNS-1:0] s2_code;
  logic [RESIDUES-1:0][SLOT_SYMBOLS-1:0] bank_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_tag <= '0;
      s2_record_valid <= 1'b0;
    end else if (advance) begin
      s2_tag <= s1_tag;
      s2_record_valid <= s1_record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_hard <= s1_hard;
      s2_code <= tap_code;
      if (s1_record_valid) begin
        s2_record <= s1_record;
      end
    end
  end

  // History banks, one per residue and lane part
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] tap_value;

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    for (genvar part = 0; part < GROUP_PARTS; part++) begin : g_part
      localparam int unsigned Low = part_first(group * GROUP_PARTS + part);
      localparam int unsigned Width = part_lanes(part);
      localparam int unsigned Column6 = column_of(Low, KSEL_6);
      localparam int unsigned Column12 = column_of(Low, KSEL_12);
      localparam int unsigned Column18 = column_of(Low, KSEL_18);
      localparam int unsigned Column24 = column_of(Low, KSEL_24);

      logic [RESIDUES-1:0] part_read;
      logic [RESIDUES-1:0][WORD_W-1:0] part_word;
      tap_code_t [ROWS-1:0] part_code;

      always_comb begin
        for (int residue = 0; residue < RESIDUES; residue++) begin
          case (s1_record.profile.ksel)
            KSEL_6: begin
              part_read[residue] = column_read[residue][Column6];
              part_word[residue] = column_word[residue][Column6];
            end
            KSEL_12: begin
              part_read[residue] = column_read[residue][Column12];
              part_word[residue] = column_word[residue][Column12];
            end
            KSEL_18: begin
              part_read[residue] = column_read[residue][Column18];
              part_word[residue] = column_word[residue][Column18];
            end
            default: begin
              part_read[residue] = column_read[residue][Column24];
              part_word[residue] = column_word[residue][Column24];
            end
          endcase
        end

        for (int row = 0; row < ROWS; row++) begin
          case (s2_record.profile.ksel)
            KSEL_6:  part_code[row] = s2_code[row][Column6];
            KSEL_12: part_code[row] = s2_code[row][Column12];
            KSEL_18: part_code[row] = s2_code[row][Column18];
            default: part_code[row] = s2_code[row][Column24];
          endcase
        end
      end

      for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_bank
        logic read_enable;

        assign read_enable = advance && s1_tag.valid && part_read[residue];

        hv_ram_1r1w #(
            .DEPTH(HISTORY_WORDS),
            .WIDTH(Width)
        ) history_bank (
            .clk          (clk),
            .rst_n        (rst_n),
            .write_enable (history_write[residue]),
            .write_address(s1_tag.index[HISTORY_W-1:RESIDUE_W]),
            .write_data   (s1_hard[Low+:Width]),
            .read_enable  (read_enable),
            .read_address (part_word[residue]),
            .read_data    (bank_data[residue][Low+:Width])
        );
      end

      // A delay-0 tap takes the slot itself, a tap before the frame reads zero
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar lane = Low; lane < Low + Width; lane++) begin : g_lane
          assign tap_value[row][lane] = part_code[row].in_frame &&
              (part_code[row].current ? s2_hard[lane] : bank_data[part_code[row].residue][lane]);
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
        .ksel     (s2_record.profile.ksel),
        .rotation (s2_record.profile.rotation[row]),
        .lanes_in (tap_value[row]),
        .lanes_out(rotated[row])
    );
  end

  // Stage 3: column XOR of every check
  slot_tag_t s3_tag;
  logic s3_record_valid;
  frame_record_t s3_record;
  logic [SLOT_SYMBOLS-1:0] s3_hard;
  logic [ROWS-1:0][SLOT_SYMBOLS-1:0] s3_rotated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_tag <= '0;
      s3_record_valid <= 1'b0;
    end else if (advance) begin
      s3_tag <= s2_tag;
      s3_record_valid <= s2_record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_hard <= s2_hard;
      s3_rotated <= rotated;
      if (s2_record_valid) begin
        s3_record <= frame_fields(s2_record);
      end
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

  assign syndrome = kind_syndrome[s3_record.profile.ksel];

  // Stage 4: unsatisfied checks per row
  slot_tag_t s4_tag;
  logic s4_record_valid;
  frame_record_t s4_record;
  logic [SLOT_SYMBOLS-1:0] s4_hard;
  logic [ROWS-1:0][GROUP_LANES-1:0] s4_syndrome;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_tag <= '0;
      s4_record_valid <= 1'b0;
    end else if (advance) begin
      s4_tag <= s3_tag;
      s4_record_valid <= s3_record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_hard <= s3_hard;
      s4_syndrome <= syndrome;
      if (s3_record_valid) begin
        s4_record <= s3_record;
      end
    end
  end

  // Stage 5: slot weight and frame sum
  slot_tag_t s5_tag;
  logic s5_record_valid;
  frame_record_t s5_record;
  logic [SLOT_SYMBOLS-1:0] s5_hard;
  logic [ROWS-1:0][CHECK_COUNT_W-1:0] s5_row_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_tag <= '0;
      s5_record_valid <= 1'b0;
    end else if (advance) begin
      s5_tag <= s4_tag;
      s5_record_valid <= s4_record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_hard <= s4_hard;
      for (int row = 0; row < ROWS; row++) begin
        s5_row_weight[row] <= count_checks(s4_syndrome[row]);
      end
      if (s4_record_valid) begin
        s5_record <= s4_record;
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

  // Stage 6: decisions out. The weight register sums the frame so far and is complete on the
  // frame's last slot.
  slot_tag_t s6_tag;
  logic s6_record_valid;
  frame_record_t s6_record;
  logic [SLOT_SYMBOLS-1:0] s6_hard;
  logic [WEIGHT_W-1:0] s6_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_tag <= '0;
      s6_record_valid <= 1'b0;
      s6_weight <= '0;
    end else if (advance) begin
      s6_tag <= s5_tag;
      s6_record_valid <= s5_record_valid;
      if (s5_tag.valid) begin
        s6_weight <= (s5_tag.first ? '0 : s6_weight) + WEIGHT_W'(slot_weight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_hard <= s5_hard;
      if (s5_record_valid) begin
        s6_record <= s5_record;
      end
    end
  end

  assign decision.tag = s6_tag;
  assign decision.hard = s6_hard;
  assign decision.record_valid = s6_record_valid;
  assign decision.record = s6_record;
  assign decision.syndrome_weight = s6_weight;

  // Corrected counts
  assign corrected_events.events = '0;

  if (STATS_EN) begin : g_stats
    localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LANES + 1);

    function automatic logic [GROUP_COUNT_W-1:0] count_lanes(logic [GROUP_LANES-1:0] lanes);
      logic [GROUP_COUNT_W-1:0] count = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        count += GROUP_COUNT_W'(lanes[lane]);
      end
      return count;
    endfunction

    logic [SLOT_SYMBOLS-1:0] s1_channel;
    logic [SLOT_SYMBOLS-1:0] became_zero;
    logic [SLOT_SYMBOLS-1:0] became_one;

    always_ff @(posedge clk) begin
      if (advance) begin
        s1_channel <= channel.hard;
      end
    end

    assign became_zero = s1_channel & ~s1_hard;
    assign became_one  = ~s1_channel & s1_hard;

    // Per lane group, then per slot
    logic [LANE_GROUPS-1:0][GROUP_COUNT_W-1:0] s2_ones;
    logic [LANE_GROUPS-1:0][GROUP_COUNT_W-1:0] s2_zeros;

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
      end else if (advance && s2_tag.valid) begin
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
