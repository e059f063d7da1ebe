// Information reorder, tail and shortening strip, 128-bit gearbox and output FIFOs of the decoder
//
// Each frame slot gives its information bits below the frame's B, and a gearbox packs them into
// 128-bit beats. With the soft output every bit travels through the gearbox with its reliability,
// and each beat is split into a hard beat for dec_out and a soft beat for soft_out, which enter
// two output FIFOs together and leave them apart. The gearbox releases a beat only once a bit past
// it has arrived, so a frame's final beat, full or partial, stays in it until the frame's last slot
// brings the syndrome weight and leaves with tlast and the status. The credit to the frame
// scheduler keeps room in the fuller FIFO for every beat that an advance can still bring.
module hv_egress
  import hv_pkg::*;
#(
    parameter bit SOFT_EN = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           hv_flow_if.egress                     flow,
           hv_decision_if.sink                   decision,
    output logic                                 dec_out_tvalid,
    input  logic                                 dec_out_tready,
    output logic               [     BEAT_W-1:0] dec_out_tdata,
    output logic                                 dec_out_tlast,
    output logic               [ DEC_USER_W-1:0] dec_out_tuser,
    output logic                                 soft_out_tvalid,
    input  logic                                 soft_out_tready,
    output logic               [SOFT_BEAT_W-1:0] soft_out_tdata,
    output logic                                 soft_out_tlast,
           hv_event_if.source                    events
);

  localparam int unsigned FILL_W = $clog2(BEAT_W + MAX_INFO_BITS + 1);
  localparam int unsigned GEAR_W = BEAT_W + MAX_INFO_BITS;
  localparam int unsigned FINE_SHIFT_W = 4;
  localparam int unsigned COARSE_SHIFT_W = FILL_W - FINE_SHIFT_W;
  localparam int unsigned FINE_W = MAX_INFO_BITS + 2 ** FINE_SHIFT_W - 1;

  // Gearbox element of one information bit: the hard decision in bit 0 and the reliability above it
  localparam int unsigned ELEMENT_W = SOFT_EN ? 1 + RELIABILITY_W : 1;
  localparam int unsigned FINE_BITS = FINE_W * ELEMENT_W;
  localparam int unsigned GEAR_BITS = GEAR_W * ELEMENT_W;
  localparam int unsigned BEAT_BITS = BEAT_W * ELEMENT_W;

  // Output FIFOs. Beats enter only in advance cycles, one at most, so the credit needs room for the
  // advance already decided when the scheduler sees it drop and for the one it starts on seeing it.
  localparam int unsigned OUTPUT_DEPTH = 16;
  localparam int unsigned CREDIT_RESERVE = 2;
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);

  // What a slot does in the gearbox
  typedef struct packed {
    logic slot;
    logic first;
    logic emit;
    logic flush;
    logic marker;
  } step_t;

  typedef struct packed {
    logic last;
    dec_status_t user;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic last;
    logic [SOFT_BEAT_W-1:0] data;
  } soft_beat_t;

  typedef logic [ELEMENT_W-1:0] element_t;

  // Frame fields in use
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    ksel_e ksel;
    logic [SLOT_INDEX_W-1:0] forced_slot;
    logic [INFO_W-1:0] forced_info;
    stage_count_t skipped;
  } frame_t;

  // Advance copy
  logic advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= flow.advance_next;
    end
  end

  // Stage 1: decisions in
  slot_tag_t s1_tag;
  logic [SLOT_SYMBOLS-1:0] s1_hard;
  element_t [SLOT_SYMBOLS-1:0] s1_element;
  logic [WEIGHT_W-1:0] s1_weight;
  ecc_flags_t s1_ecc;
  frame_t s1_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_tag <= '0;
    end else if (advance) begin
      s1_tag <= decision.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_hard   <= decision.hard;
      s1_weight <= decision.syndrome_weight;
      s1_ecc    <= decision.ecc;
      if (decision.record_valid) begin
        s1_frame.tag <= decision.record.tag;
        s1_frame.ksel <= decision.record.profile.ksel;
        s1_frame.forced_slot <= decision.record.forced_slot;
        s1_frame.forced_info <= decision.record.forced_info;
        s1_frame.skipped <= decision.record.skipped;
      end
    end
  end

  logic unused_record;
  assign unused_record = ^decision.record;

  if (SOFT_EN) begin : g_soft_in
    reliability_slot_t s1_reliability;

    always_ff @(posedge clk) begin
      if (advance) begin
        s1_reliability <= decision.reliability;
      end
    end

    for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_element
      assign s1_element[symbol] = {s1_reliability[symbol], s1_hard[symbol]};
    end
  end else begin : g_hard_in
    logic unused_reliability;
    assign unused_reliability = ^decision.reliability;
    assign s1_element = s1_hard;
  end

  // Information positions in ascending symbol order
  element_t [KSELS-1:0][MAX_INFO_BITS-1:0] kind_info;

  always_comb begin
    kind_info = '0;
    for (int kind = 0; kind < KSELS; kind++) begin
      for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        int index;
        index = info_index(symbol, ksel_e'(kind));
        if (index >= 0) kind_info[kind][index] = s1_element[symbol];
      end
    end
  end

  // Bits kept from this slot: all of them before forced_slot, forced_info of them there
  logic [INFO_W-1:0] slot_bits;
  logic [INFO_W-1:0] kept;
  element_t [MAX_INFO_BITS-1:0] kept_info;

  always_comb begin
    slot_bits = information_bits(s1_frame.ksel);

    if (s1_tag.index < s1_frame.forced_slot) begin
      kept = slot_bits;
    end else if (s1_tag.index == s1_frame.forced_slot) begin
      kept = s1_frame.forced_info;
    end else begin
      kept = '0;
    end

    for (int unsigned bit_index = 0; bit_index < MAX_INFO_BITS; bit_index++) begin
      kept_info[bit_index] = kind_info[s1_frame.ksel][bit_index] &
          {ELEMENT_W{bit_index < 32'(kept)}};
    end
  end

  // Gearbox fill. A beat leaves once the fill passes BEAT_W, so the fill after a slot is 0 to
  // BEAT_W and the frame's final beat is still held when the last slot arrives.
  logic [FILL_W-1:0] fill;
  logic [FILL_W-1:0] fill_before;
  logic [FILL_W-1:0] fill_total;
  logic emit;

  assign fill_before = s1_tag.first ? '0 : fill;
  assign fill_total = fill_before + FILL_W'(kept);
  assign emit = fill_total > FILL_W'(BEAT_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (advance && s1_tag.valid) begin
      fill <= emit ? fill_total - FILL_W'(BEAT_W) : fill_total;
    end
  end

  // Frame status, complete on the last slot
  step_t step;
  dec_status_t status;

  always_comb begin
    step.slot = s1_tag.valid;
    step.first = s1_tag.first;
    step.emit = s1_tag.valid && emit;
    step.flush = s1_tag.valid && s1_tag.last;
    step.marker = s1_tag.error;

    status = '0;
    status.tag = s1_frame.tag;
    if (s1_tag.error) begin
      status.desc_invalid = 1'b1;
    end else begin
      status.uncorrectable = s1_weight != '0;
      status.tlast_early = s1_tag.tlast_early;
      status.tlast_missing = s1_tag.tlast_missing;
      status.syndrome_weight = s1_weight;
      status.ecc_corrected = s1_ecc.corrected;
      status.ecc_uncorrectable = s1_ecc.uncorrectable;
      status.stages = STAGE_COUNT_W'(STAGES) - s1_frame.skipped;
    end
  end

  // Stage 2: fine shift
  step_t s2_step;
  dec_status_t s2_status;
  element_t [MAX_INFO_BITS-1:0] s2_info;
  logic [FILL_W-1:0] s2_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_step <= '0;
    end else if (advance) begin
      s2_step <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_status <= status;
      s2_info   <= kept_info;
      s2_shift  <= fill_before;
    end
  end

  // Stage 3: coarse shift
  step_t s3_step;
  dec_status_t s3_status;
  element_t [FINE_W-1:0] s3_info;
  logic [COARSE_SHIFT_W-1:0] s3_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_step <= '0;
    end else if (advance) begin
      s3_step <= s2_step;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_status <= s2_status;
      s3_info   <= FINE_BITS'(s2_info) << (ELEMENT_W * 32'(s2_shift[FINE_SHIFT_W-1:0]));
      s3_shift  <= s2_shift[FILL_W-1:FINE_SHIFT_W];
    end
  end

  // Stage 4: merge with the bits held
  step_t s4_step;
  dec_status_t s4_status;
  element_t [GEAR_W-1:0] s4_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_step <= '0;
    end else if (advance) begin
      s4_step <= s3_step;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_status <= s3_status;
      s4_info   <= GEAR_BITS'(s3_info) << (ELEMENT_W * 32'({s3_shift, FINE_SHIFT_W'(0)}));
    end
  end

  element_t [BEAT_W-1:0] held;
  element_t [GEAR_W-1:0] gear;
  logic [BEAT_W-1:0] gear_hard;

  assign gear = (s4_step.first ? '0 : GEAR_BITS'(held)) | s4_info;

  always_ff @(posedge clk) begin
    if (advance && s4_step.slot) begin
      held <= s4_step.emit ? BEAT_BITS'(gear[GEAR_W-1:BEAT_W]) : gear[BEAT_W-1:0];
    end
  end

  for (genvar position = 0; position < BEAT_W; position++) begin : g_gear_hard
    assign gear_hard[position] = gear[position][0];
  end

  // Stage 5: beats to the FIFOs
  logic  s5_valid;
  beat_t s5_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else if (advance) begin
      s5_valid <= s4_step.emit || s4_step.flush || s4_step.marker;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_beat.last <= s4_step.flush || s4_step.marker;
      s5_beat.user <= s4_step.flush || s4_step.marker ? s4_status : '0;
      s5_beat.data <= s4_step.marker ? '0 : gear_hard;
    end
  end

  // Hard FIFO
  logic push;
  logic pop;
  logic output_empty;
  logic unused_full;
  logic [OUTPUT_COUNT_W-1:0] output_count;
  beat_t output_beat;

  // A beat written in an advance is valid on dec_out in the next cycle, so the five stages and the
  // write make EGRESS_LATENCY at continuous advance
  assign push = advance && s5_valid;
  assign pop  = dec_out_tvalid && dec_out_tready;

  hv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) output_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(s5_beat),
      .pop      (pop),
      .pop_data (output_beat),
      .full     (unused_full),
      .empty    (output_empty),
      .count    (output_count)
  );

  // Low from the first cycle that reset is sampled low, before the FIFO count clears. The FIFO data
  // is not reset, so tlast is masked to stay known while no beat is offered.
  assign dec_out_tvalid = rst_n && !output_empty;
  assign dec_out_tdata  = output_beat.data;
  assign dec_out_tlast  = dec_out_tvalid && output_beat.last;
  assign dec_out_tuser  = output_beat.user;

  // Soft FIFO, pushed with the hard FIFO and read on its own
  logic soft_push;
  logic unused_soft_full;
  logic [OUTPUT_COUNT_W-1:0] soft_count;
  logic [OUTPUT_COUNT_W:0] count_next;
  logic [OUTPUT_COUNT_W:0] fuller_next;

  assign count_next = (OUTPUT_COUNT_W + 1)'(output_count) + (OUTPUT_COUNT_W + 1)'(push) -
      (OUTPUT_COUNT_W + 1)'(pop);

  if (SOFT_EN) begin : g_soft
    localparam int unsigned SOFT_FIFO_WIDTH = $bits(soft_beat_t);
    localparam int unsigned SOFT_FIFO_DEPTH = OUTPUT_DEPTH;

    // A FIFO of this size would go to register-file macros, which the released floorplan routed
    // clean only in columns at the core's edges. We keep it in flops, as slices that each stay
    // within the RAM wrapper's flop limit.
    localparam int unsigned SOFT_SLICES = (SOFT_FIFO_WIDTH * SOFT_FIFO_DEPTH +
        hv_prim_pkg::FLOP_ARRAY_MAX_BITS - 1) / hv_prim_pkg::FLOP_ARRAY_MAX_BITS;
    localparam int unsigned SOFT_SLICE_W = (SOFT_FIFO_WIDTH + SOFT_SLICES - 1) / SOFT_SLICES;
    localparam int unsigned SOFT_STORE_W = SOFT_SLICES * SOFT_SLICE_W;

    // q = -m for a hard one, so a small negative posterior gives q = 0 with the hard bit set
    function automatic logic [SOFT_W-1:0] soft_value(element_t element);
      logic [SOFT_W-1:0] magnitude;
      magnitude = {1'b0, element[ELEMENT_W-1:1]};
      return element[0] ? -magnitude : magnitude;
    endfunction

    soft_beat_t s5_soft;

    always_ff @(posedge clk) begin
      if (advance) begin
        s5_soft.last <= s4_step.flush || s4_step.marker;
        for (int position = 0; position < BEAT_W; position++) begin
          s5_soft.data[SOFT_W*position+:SOFT_W] <= s4_step.marker ? '0 : soft_value(gear[position]);
        end
      end
    end

    logic soft_pop;
    logic [SOFT_STORE_W-1:0] soft_push_data;
    logic [SOFT_STORE_W-1:0] soft_pop_data;
    logic [SOFT_SLICES-1:0] slice_full;
    logic [SOFT_SLICES-1:0] slice_empty;
    logic [SOFT_SLICES-1:0][OUTPUT_COUNT_W-1:0] slice_count;
    soft_beat_t soft_head;

    assign soft_push = push;
    assign soft_pop = soft_out_tvalid && soft_out_tready;
    assign soft_push_data = SOFT_STORE_W'(s5_soft);

    for (genvar slice = 0; slice < SOFT_SLICES; slice++) begin : g_slice
      hv_fifo #(
          .WIDTH(SOFT_SLICE_W),
          .DEPTH(SOFT_FIFO_DEPTH)
      ) soft_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (soft_push),
          .push_data(soft_push_data[slice*SOFT_SLICE_W+:SOFT_SLICE_W]),
          .pop      (soft_pop),
          .pop_data (soft_pop_data[slice*SOFT_SLICE_W+:SOFT_SLICE_W]),
          .full     (slice_full[slice]),
          .empty    (slice_empty[slice]),
          .count    (slice_count[slice])
      );
    end

    // The slices hold the same entries, so the first one stands for all
    logic unused_slices;
    assign unused_slices = ^{slice_full, slice_empty, slice_count, soft_pop_data};
    assign unused_soft_full = slice_full[0];
    assign soft_count = slice_count[0];
    assign soft_head = soft_pop_data[SOFT_FIFO_WIDTH-1:0];

    assign soft_out_tvalid = rst_n && !slice_empty[0];
    assign soft_out_tdata = soft_head.data;
    assign soft_out_tlast = soft_out_tvalid && soft_head.last;

    // The fuller FIFO decides the credit
    logic [OUTPUT_COUNT_W:0] soft_count_next;

    assign soft_count_next = (OUTPUT_COUNT_W + 1)'(soft_count) + (OUTPUT_COUNT_W + 1)'(soft_push) -
        (OUTPUT_COUNT_W + 1)'(soft_pop);
    assign fuller_next = soft_count_next > count_next ? soft_count_next : count_next;
  end else begin : g_no_soft
    logic unused_soft;
    assign unused_soft = ^{soft_out_tready, soft_push, unused_soft_full, soft_count};
    assign soft_push = 1'b0;
    assign unused_soft_full = 1'b0;
    assign soft_count = '0;
    assign soft_out_tvalid = 1'b0;
    assign soft_out_tdata = '0;
    assign soft_out_tlast = 1'b0;
    assign fuller_next = count_next;
  end

  // Credit
  logic credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= 1'b0;
    end else begin
      credit <= fuller_next <= (OUTPUT_COUNT_W + 1)'(OUTPUT_DEPTH - CREDIT_RESERVE);
    end
  end

  assign flow.credit = credit;

  // Frame events, when the frame's last beat enters the FIFOs
  event_t frame_events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_events <= '0;
    end else begin
      frame_events <= '0;
      if (push && s5_beat.last) begin
        frame_events.dec_frame <= !s5_beat.user.desc_invalid;
        frame_events.dec_uncorrectable <= s5_beat.user.uncorrectable;
        frame_events.dec_desc_invalid <= s5_beat.user.desc_invalid;
        frame_events.dec_tlast_early <= s5_beat.user.tlast_early;
        frame_events.dec_tlast_missing <= s5_beat.user.tlast_missing;
        if (!s5_beat.user.desc_invalid) begin
          frame_events.dec_skipped <= STAGE_COUNT_W'(STAGES) - s5_beat.user.stages;
        end
      end
    end
  end

  assign events.events = frame_events;
  assign events.corrected_ones = '0;
  assign events.corrected_zeros = '0;

endmodule
