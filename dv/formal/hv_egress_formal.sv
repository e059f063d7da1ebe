// Formal harness of hv_egress: credit, lead and beat order of the two output FIFOs, and the frame
// ends, beat counts and bit placement of the beats that enter them
module hv_egress_formal
  import hv_pkg::*;
#(
    // Property set: CREDIT or ORDER for any slot stream, or FRAME_ENDS, BEATS or BITS for a
    // well-formed one
    parameter int unsigned PROOF = 0,
    parameter bit SOFT_EN = 1'b1,
    localparam int unsigned SYMBOL_W = $clog2(SLOT_SYMBOLS)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 advance_next,
    input logic                                 dec_out_tready,
    input logic                                 soft_out_tready,
    input slot_tag_t                            tag,
    input logic              [SLOT_SYMBOLS-1:0] hard,
    input reliability_slot_t                    reliability,
    input logic                                 record_valid,
    input frame_record_t                        record,
    input logic              [    WEIGHT_W-1:0] syndrome_weight,
    input ecc_flags_t                           ecc,
    // Choices of the tracked frame, of the tracked symbol in one of its slots and of the tracked
    // output beat
    input logic                                 pick_frame,
    input logic                                 pick_bit,
    input logic              [    SYMBOL_W-1:0] pick_symbol,
    input logic                                 pick_beat
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_W);
  localparam int unsigned BEAT_INDEX_W = BITS_W - BEAT_SHIFT + 1;
  localparam int unsigned NO_INFO = 2 ** (INFO_W + 1) - 1;

  // Property sets
  localparam int unsigned CREDIT = 0;
  localparam int unsigned FRAME_ENDS = 1;
  localparam int unsigned BEATS = 2;
  localparam int unsigned BITS = 3;
  localparam int unsigned ORDER = 4;

  // Output FIFOs as built in the egress
  localparam int unsigned OUTPUT_DEPTH = 16;
  localparam int unsigned CREDIT_LIMIT = 14;
  localparam int unsigned COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(OUTPUT_DEPTH);
  localparam int unsigned SOFT_ENTRY_W = SOFT_BEAT_W + 1;
  localparam int unsigned SOFT_SLICES = (SOFT_ENTRY_W * OUTPUT_DEPTH +
      hv_prim_pkg::FLOP_ARRAY_MAX_BITS - 1) / hv_prim_pkg::FLOP_ARRAY_MAX_BITS;
  localparam int unsigned SOFT_SLICE_W = (SOFT_ENTRY_W + SOFT_SLICES - 1) / SOFT_SLICES;

  // Advances from a slot's arrival to the push of the beat it completes
  localparam int unsigned PUSH_STAGES = 5;

  // Information index of each symbol, in ascending symbol order without the parity columns
  typedef logic [KSELS-1:0][SLOT_SYMBOLS-1:0][INFO_W:0] info_index_t;

  function automatic info_index_t build_info_index();
    info_index_t table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      int unsigned position = 0;
      for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        table_value[kind][symbol] = (INFO_W + 1)'(NO_INFO);
        if (ksel_supported(ksel_e'(kind))) begin
          int unsigned column = symbol / delta_of(ksel_e'(kind));
          if (column != parity_column(
                  ksel_e'(kind), 0
              ) && column != parity_column(
                  ksel_e'(kind), 1
              ) && column != parity_column(
                  ksel_e'(kind), 2
              )) begin
            table_value[kind][symbol] = (INFO_W + 1)'(position);
            position++;
          end
        end
      end
    end
    return table_value;
  endfunction

  function automatic logic [KSELS-1:0][INFO_W-1:0] build_info_bits();
    logic [KSELS-1:0][INFO_W-1:0] table_value;
    for (int kind = 0; kind < KSELS; kind++) begin
      table_value[kind] = INFO_W'(info_bits_of(ksel_e'(kind)));
    end
    return table_value;
  endfunction

  function automatic logic [KSELS-1:0] build_supported();
    logic [KSELS-1:0] table_value;
    for (int kind = 0; kind < KSELS; kind++) table_value[kind] = ksel_supported(ksel_e'(kind));
    return table_value;
  endfunction

  localparam info_index_t INFO_INDEX = build_info_index();
  localparam logic [KSELS-1:0][INFO_W-1:0] INFO_BITS = build_info_bits();
  localparam logic [KSELS-1:0] SUPPORTED = build_supported();

  hv_flow_if flow ();
  hv_decision_if decision ();
  hv_event_if events ();

  logic                          dec_out_tvalid;
  logic        [     BEAT_W-1:0] dec_out_tdata;
  logic                          dec_out_tlast;
  dec_status_t                   dec_out_tuser;
  logic                          soft_out_tvalid;
  logic        [SOFT_BEAT_W-1:0] soft_out_tdata;
  logic                          soft_out_tlast;

  assign flow.advance_next = advance_next;
  assign decision.tag = tag;
  assign decision.hard = hard;
  assign decision.reliability = reliability;
  assign decision.record_valid = record_valid;
  assign decision.record = record;
  assign decision.syndrome_weight = syndrome_weight;
  assign decision.ecc = ecc;

  hv_egress #(
      .SOFT_EN(SOFT_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flow           (flow),
      .decision       (decision),
      .dec_out_tvalid (dec_out_tvalid),
      .dec_out_tready (dec_out_tready),
      .dec_out_tdata  (dec_out_tdata),
      .dec_out_tlast  (dec_out_tlast),
      .dec_out_tuser  (dec_out_tuser),
      .soft_out_tvalid(soft_out_tvalid),
      .soft_out_tready(soft_out_tready),
      .soft_out_tdata (soft_out_tdata),
      .soft_out_tlast (soft_out_tlast),
      .events         (events)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The scheduler advances only with credit
  always_comb begin
    if (rst_n && advance_next) assume (flow.credit);
  end

  logic hard_pop;
  logic soft_pop;

  assign hard_pop = dec_out_tvalid && dec_out_tready;
  assign soft_pop = soft_out_tvalid && soft_out_tready;

  // Room in both FIFOs while credit is high and in every advance, which makes the credit inductive
  if (PROOF == CREDIT || PROOF == ORDER) begin : g_room
    logic [COUNT_W-1:0] fuller;

    assign fuller = dut.soft_count > dut.output_count ? dut.soft_count : dut.output_count;

    always_comb begin
      if (rst_n) begin
        credit_room : assert (!flow.credit || 32'(fuller) <= CREDIT_LIMIT);
        advance_room : assert (!dut.advance || 32'(fuller) <= CREDIT_LIMIT + 1);
      end
    end
  end

  if (PROOF == CREDIT) begin : g_credit

    // Credit keeps room for every beat
    always_comb begin
      if (rst_n) begin
        push_never_full : assert (!(dut.push && dut.unused_full));
        hard_count_in_range : assert (32'(dut.output_count) <= OUTPUT_DEPTH);
      end
    end

    if (SOFT_EN) begin : g_soft

      // Every slice of the soft FIFO
      always_comb begin
        if (rst_n) begin
          soft_push_never_full : assert (!(dut.soft_push && dut.g_soft.slice_full != '0));
        end
      end

      // Beats taken from dec_out less beats taken from soft_out, since reset
      localparam int unsigned LEAD_W = 7;

      logic signed [LEAD_W-1:0] lead_q;
      logic hard_taken_q;
      logic soft_taken_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lead_q <= '0;
          hard_taken_q <= 1'b0;
          soft_taken_q <= 1'b0;
        end else begin
          lead_q <= lead_q + LEAD_W'(hard_pop) - LEAD_W'(soft_pop);
          if (hard_pop) hard_taken_q <= 1'b1;
          if (soft_pop) soft_taken_q <= 1'b1;
        end
      end

      always_comb begin
        if (rst_n) begin
          lead_in_range : assert (lead_q <= 7'sd16 && lead_q >= -7'sd16);
        end
      end

      // The slices move together, and the lead is the difference of the counts
      for (genvar slice = 0; slice < SOFT_SLICES; slice++) begin : g_slice
        always_comb begin
          if (rst_n) begin
            slice_count_shared : assert (dut.g_soft.slice_count[slice] == dut.soft_count);
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          soft_count_in_range : assert (32'(dut.soft_count) <= OUTPUT_DEPTH);
          lead_counted : assert (lead_q == LEAD_W'(dut.soft_count) - LEAD_W'(dut.output_count));
        end
      end

      // While one stream has taken nothing since reset, the other reaches a lead of 15 and 16
      always_comb begin
        if (rst_n) begin
          hard_lead_15 : cover (!soft_taken_q && lead_q == 7'sd15);
          hard_lead_16 : cover (!soft_taken_q && lead_q == 7'sd16);
          soft_lead_15 : cover (!hard_taken_q && lead_q == -7'sd15);
          soft_lead_16 : cover (!hard_taken_q && lead_q == -7'sd16);
        end
      end

    end

  end else if (PROOF == ORDER) begin : g_order

    typedef struct packed {
      logic last;
      dec_status_t user;
      logic [BEAT_W-1:0] data;
    } beat_t;

    logic push;

    assign push = dut.push;

    // Beats pushed and not yet taken on dec_out
    logic [COUNT_W-1:0] hard_waiting_q;

    always_ff @(posedge clk) begin
      if (!rst_n) hard_waiting_q <= '0;
      else hard_waiting_q <= hard_waiting_q + COUNT_W'(push) - COUNT_W'(hard_pop);
    end

    // Tracked beat, followed on each stream until taken there
    logic start_tracking;
    logic chosen_q;
    logic hard_tracked_q;
    logic [COUNT_W-1:0] hard_ahead_q;
    beat_t tracked_beat_q;

    assign start_tracking = rst_n && push && pick_beat && !chosen_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chosen_q <= 1'b0;
        hard_tracked_q <= 1'b0;
        hard_ahead_q <= '0;
      end else if (start_tracking) begin
        chosen_q <= 1'b1;
        hard_tracked_q <= 1'b1;
        hard_ahead_q <= hard_waiting_q - COUNT_W'(hard_pop);
        tracked_beat_q <= dut.s5_beat;
      end else if (hard_tracked_q && hard_pop) begin
        if (hard_ahead_q == '0) hard_tracked_q <= 1'b0;
        else hard_ahead_q <= hard_ahead_q - 1'b1;
      end
    end

    // Properties
    always_comb begin
      if (rst_n) begin
        hard_count_follows : assert (dut.output_count == hard_waiting_q);
        hard_valid_when_waiting : assert (dec_out_tvalid == (hard_waiting_q != '0));
        hard_tracked_inside : assert (!hard_tracked_q || hard_ahead_q < hard_waiting_q);
        hard_tracked_in_order :
        assert (!hard_tracked_q || hard_ahead_q != '0 || dec_out_tdata == tracked_beat_q.data
            && dec_out_tlast == tracked_beat_q.last && dec_out_tuser == tracked_beat_q.user);
      end
    end

    // Invariants of the FIFO storage, which make the proof inductive
    logic [POINTER_W-1:0] hard_tracked_entry;

    assign hard_tracked_entry = dut.output_fifo.read_pointer + POINTER_W'(hard_ahead_q);

    always_comb begin
      if (rst_n) begin
        hard_pointers :
        assert (dut.output_fifo.write_pointer - dut.output_fifo.read_pointer
            == POINTER_W'(dut.output_count));
        hard_tracked_stored :
        assert (!hard_tracked_q
            || dut.output_fifo.g_flops.storage[hard_tracked_entry] == tracked_beat_q);
      end
    end

    if (SOFT_EN) begin : g_soft

      typedef struct packed {
        logic last;
        logic [SOFT_BEAT_W-1:0] data;
      } soft_beat_t;

      // Beats pushed and not yet taken on soft_out
      logic [COUNT_W-1:0] soft_waiting_q;

      always_ff @(posedge clk) begin
        if (!rst_n) soft_waiting_q <= '0;
        else soft_waiting_q <= soft_waiting_q + COUNT_W'(push) - COUNT_W'(soft_pop);
      end

      logic soft_tracked_q;
      logic [COUNT_W-1:0] soft_ahead_q;
      soft_beat_t tracked_soft_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          soft_tracked_q <= 1'b0;
          soft_ahead_q   <= '0;
        end else if (start_tracking) begin
          soft_tracked_q <= 1'b1;
          soft_ahead_q   <= soft_waiting_q - COUNT_W'(soft_pop);
          tracked_soft_q <= dut.g_soft.s5_soft;
        end else if (soft_tracked_q && soft_pop) begin
          if (soft_ahead_q == '0) soft_tracked_q <= 1'b0;
          else soft_ahead_q <= soft_ahead_q - 1'b1;
        end
      end

      always_comb begin
        if (rst_n) begin
          soft_valid_when_waiting : assert (soft_out_tvalid == (soft_waiting_q != '0));
          soft_tracked_inside : assert (!soft_tracked_q || soft_ahead_q < soft_waiting_q);
          soft_tracked_in_order :
          assert (!soft_tracked_q || soft_ahead_q != '0 || soft_out_tdata == tracked_soft_q.data
              && soft_out_tlast == tracked_soft_q.last);
        end
      end

      // Each slice holds its own part of every soft beat
      logic [SOFT_SLICES*SOFT_SLICE_W-1:0] tracked_soft_entry;

      assign tracked_soft_entry = (SOFT_SLICES * SOFT_SLICE_W)'(tracked_soft_q);

      for (genvar slice = 0; slice < SOFT_SLICES; slice++) begin : g_slice
        logic [POINTER_W-1:0] write_pointer;
        logic [POINTER_W-1:0] read_pointer;
        logic [COUNT_W-1:0] count;
        logic [SOFT_SLICE_W-1:0] tracked_part;

        assign write_pointer = dut.g_soft.g_slice[slice].soft_fifo.write_pointer;
        assign read_pointer = dut.g_soft.g_slice[slice].soft_fifo.read_pointer;
        assign count = dut.g_soft.g_slice[slice].soft_fifo.count;
        assign tracked_part = tracked_soft_entry[slice*SOFT_SLICE_W+:SOFT_SLICE_W];

        always_comb begin
          if (rst_n) begin
            soft_count_follows : assert (count == soft_waiting_q);
            soft_pointers : assert (write_pointer - read_pointer == POINTER_W'(count));
            soft_tracked_stored :
            assert (!soft_tracked_q || dut.g_soft.g_slice[slice].soft_fifo.g_flops.storage[
                read_pointer + POINTER_W'(soft_ahead_q)] == tracked_part);
          end
        end
      end

    end else begin : g_no_soft

      always_comb begin
        if (rst_n) begin
          soft_quiet : assert (!soft_out_tvalid && !soft_out_tlast);
        end
      end

    end

  end else begin : g_frames

    // Beats are observed as they enter the output FIFOs, whose order the ORDER set covers
    logic advance;
    logic push;
    logic push_last;

    assign advance   = dut.advance;
    assign push      = dut.push;
    assign push_last = push && dut.s5_beat.last;

    // Slot stream: empty slots and markers between frames, and frames of consecutive slots
    logic                    in_frame_q;
    logic [SLOT_INDEX_W-1:0] next_index_q;
    logic [SLOT_INDEX_W-1:0] last_index_q;
    logic                    empty_slot;
    logic                    marker;
    logic                    first_slot;
    logic                    frame_slot;
    logic                    frame_end;

    assign empty_slot = !tag.valid && !tag.error && !record_valid && !tag.first && !tag.last;
    assign marker = !tag.valid && tag.error && record_valid && !tag.first && !tag.last;
    assign first_slot = tag.valid && tag.first && !tag.last && !tag.error && record_valid
        && tag.index == '0;
    assign frame_slot = tag.valid && !tag.first && !tag.error && !record_valid
        && tag.index == next_index_q && tag.last == (next_index_q == last_index_q);
    assign frame_end = marker || frame_slot && tag.last;

    always_comb begin
      if (rst_n && advance) begin
        if (in_frame_q) begin
          assume (frame_slot);
        end else begin
          assume (empty_slot || marker || first_slot);
        end
        if (first_slot) begin
          assume (record.length >= FRAME_LEN_W'(2) && record.length <= FRAME_LEN_W'(MAX_FRAME));
          assume (SUPPORTED[record.profile.ksel]);
          assume (record.forced_info < INFO_BITS[record.profile.ksel]);
          assume (FRAME_LEN_W'(record.forced_slot) < record.length);
          if (FRAME_LEN_W'(record.forced_slot) == record.length - 1'b1) begin
            assume (record.forced_info == '0);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame_q   <= 1'b0;
        next_index_q <= '0;
        last_index_q <= '0;
      end else if (advance) begin
        if (!in_frame_q && first_slot) begin
          in_frame_q   <= 1'b1;
          next_index_q <= SLOT_INDEX_W'(1);
          last_index_q <= SLOT_INDEX_W'(record.length - 1'b1);
        end else if (in_frame_q) begin
          next_index_q <= next_index_q + 1'b1;
          if (tag.last) in_frame_q <= 1'b0;
        end
      end
    end

    // Frame in progress
    logic [TAG_W-1:0] frame_tag_q;
    ksel_e frame_ksel_q;
    logic [SLOT_INDEX_W-1:0] forced_slot_q;
    logic [INFO_W-1:0] forced_info_q;

    always_ff @(posedge clk) begin
      if (advance && first_slot) begin
        frame_tag_q   <= record.tag;
        frame_ksel_q  <= record.profile.ksel;
        forced_slot_q <= record.forced_slot;
        forced_info_q <= record.forced_info;
      end
    end

    if (PROOF == FRAME_ENDS) begin : g_frame_ends

      // Frame ends on their way to the FIFO
      typedef struct packed {
        logic marker;
        logic [TAG_W-1:0] tag;
        logic [WEIGHT_W-1:0] weight;
        ecc_flags_t ecc;
        logic early;
        logic missing;
      } frame_end_t;

      logic [PUSH_STAGES-1:0] end_q;
      frame_end_t [PUSH_STAGES-1:0] end_info_q;
      frame_end_t arriving;

      always_comb begin
        arriving.marker = marker;
        arriving.tag = marker ? record.tag : frame_tag_q;
        arriving.weight = syndrome_weight;
        arriving.ecc = ecc;
        arriving.early = tag.tlast_early;
        arriving.missing = tag.tlast_missing;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          end_q <= '0;
        end else if (advance) begin
          end_q <= {end_q[PUSH_STAGES-2:0], frame_end};
        end
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          end_info_q <= {end_info_q[PUSH_STAGES-2:0], arriving};
        end
      end

      frame_end_t leaving;
      logic leaving_end;

      assign leaving = end_info_q[PUSH_STAGES-1];
      assign leaving_end = advance && end_q[PUSH_STAGES-1];

      // Properties
      always_comb begin
        if (rst_n) begin
          one_tlast_per_frame_end : assert (push_last == leaving_end);
          tlast_tag : assert (!leaving_end || dut.s5_beat.user.tag == leaving.tag);
          tlast_invalid_flag :
          assert (!leaving_end || dut.s5_beat.user.desc_invalid == leaving.marker);
          tlast_status :
          assert (!leaving_end || leaving.marker || dut.s5_beat.user.syndrome_weight
              == leaving.weight && dut.s5_beat.user.uncorrectable == (leaving.weight != '0)
              && dut.s5_beat.user.tlast_early == leaving.early
              && dut.s5_beat.user.tlast_missing == leaving.missing
              && dut.s5_beat.user.ecc_corrected == leaving.ecc.corrected
              && dut.s5_beat.user.ecc_uncorrectable == leaving.ecc.uncorrectable);
          marker_beat_empty : assert (!(leaving_end && leaving.marker) || dut.s5_beat.data == '0);
          marker_ecc_clear :
          assert (!(leaving_end && leaving.marker) ||
              !dut.s5_beat.user.ecc_corrected && !dut.s5_beat.user.ecc_uncorrectable);
        end
      end

    end else begin : g_gearbox

      // Information bits of the frame so far, from the forced positions of the record
      logic [BITS_W-1:0] frame_bits_q;
      logic [BITS_W-1:0] bits_before;
      logic [INFO_W-1:0] slot_kept;
      ksel_e slot_ksel;
      logic [SLOT_INDEX_W-1:0] slot_forced_slot;
      logic [INFO_W-1:0] slot_forced_info;

      assign slot_ksel = first_slot ? record.profile.ksel : frame_ksel_q;
      assign slot_forced_slot = first_slot ? record.forced_slot : forced_slot_q;
      assign slot_forced_info = first_slot ? record.forced_info : forced_info_q;
      assign bits_before = first_slot ? '0 : frame_bits_q;

      always_comb begin
        if (tag.index < slot_forced_slot) slot_kept = INFO_BITS[slot_ksel];
        else if (tag.index == slot_forced_slot) slot_kept = slot_forced_info;
        else slot_kept = '0;
      end

      always_ff @(posedge clk) begin
        if (advance && tag.valid) frame_bits_q <= bits_before + BITS_W'(slot_kept);
      end

      // Tracked frame: its first slot and its end on their way to the FIFO
      logic tracked_q;
      logic tracked_open_q;
      logic [PUSH_STAGES-1:0] first_q;
      logic [PUSH_STAGES-1:0] end_q;
      logic counting_q;
      logic [BEAT_INDEX_W-1:0] beats_q;
      logic [BITS_W-1:0] total_q;
      logic start_tracking;
      logic tracked_end;
      logic counting;
      logic tracked_push;

      assign start_tracking = rst_n && advance && !tracked_q && pick_frame && first_slot;
      assign tracked_end = advance && tracked_open_q && tag.last;
      assign counting = counting_q || advance && first_q[PUSH_STAGES-1];
      assign tracked_push = counting && push;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          tracked_q <= 1'b0;
          tracked_open_q <= 1'b0;
          first_q <= '0;
          end_q <= '0;
          counting_q <= 1'b0;
          beats_q <= '0;
        end else begin
          if (start_tracking) begin
            tracked_q <= 1'b1;
            tracked_open_q <= 1'b1;
          end
          if (tracked_end) begin
            tracked_open_q <= 1'b0;
            total_q <= bits_before + BITS_W'(slot_kept);
          end
          if (advance) begin
            first_q <= {first_q[PUSH_STAGES-2:0], start_tracking};
            end_q   <= {end_q[PUSH_STAGES-2:0], tracked_end};
          end
          if (counting) counting_q <= !(advance && end_q[PUSH_STAGES-1]);
          if (tracked_push) beats_q <= beats_q + 1'b1;
        end
      end

      // Tracked information bit of the tracked frame
      logic [INFO_W:0] pick_info;
      logic bit_candidate;
      logic bit_tracked_q;
      logic bit_value_q;
      logic [BITS_W-1:0] bit_position_q;

      assign pick_info = 32'(pick_symbol) < SLOT_SYMBOLS ? INFO_INDEX[slot_ksel][pick_symbol]
          : (INFO_W + 1)'(NO_INFO);
      assign bit_candidate = advance && pick_bit && !bit_tracked_q && tag.valid
          && (start_tracking || tracked_open_q) && pick_info < (INFO_W + 1)'(slot_kept);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          bit_tracked_q <= 1'b0;
        end else if (bit_candidate) begin
          bit_tracked_q <= 1'b1;
          bit_value_q <= hard[pick_symbol];
          bit_position_q <= bits_before + BITS_W'(pick_info);
        end
      end

      // Beats of the tracked frame: max(ceil(B / 128), 1) of them, tlast on the last, the tracked
      // bit at its place and zero above B
      logic [BEAT_INDEX_W-1:0] expected_beats;
      logic [BEAT_W-1:0] above_bits;

      assign expected_beats = total_q == '0 ? BEAT_INDEX_W'(1)
          : BEAT_INDEX_W'((total_q - 1'b1) >> BEAT_SHIFT) + 1'b1;

      always_comb begin
        for (int unsigned position = 0; position < BEAT_W; position++) begin
          above_bits[position] = {beats_q, BEAT_SHIFT'(position)}
              >= (BEAT_INDEX_W + BEAT_SHIFT)'(total_q);
        end
      end

      // Properties
      if (PROOF == BEATS) begin : g_beats
        always_comb begin
          if (rst_n) begin
            tracked_tlast_at_end :
            assert (!tracked_push || dut.s5_beat.last == (advance && end_q[PUSH_STAGES-1]));
            tracked_beat_count :
            assert (!(tracked_push && dut.s5_beat.last) || beats_q == expected_beats - 1'b1);
          end
        end
      end else begin : g_bits
        always_comb begin
          if (rst_n) begin
            tracked_bits_above_zero :
            assert (!(tracked_push && dut.s5_beat.last) || (dut.s5_beat.data & above_bits) == '0);
            tracked_bit_placed :
            assert (!(tracked_push && bit_tracked_q && beats_q == BEAT_INDEX_W'(
                bit_position_q >> BEAT_SHIFT
            )) || dut.s5_beat.data[bit_position_q[BEAT_SHIFT-1:0]] == bit_value_q);
          end
        end
      end

    end

  end

endmodule
