// Formal harness of hv_bond_framer: slots per pair, tlast, padding, drops, flags and progress, with
// free FIFO heads that hold until popped and a flag FIFO that fills only with the framer's pushes
module hv_bond_framer_formal
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter int unsigned SLOT_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   slot_valid,
    input logic [     SLOT_W-1:0] slot_data,
    input logic                   slot_last,
    input logic                   length_valid,
    input logic [FRAME_LEN_W-1:0] length,
    input logic                   framed_tready,
    input logic                   flags_room
);

  // Phases of hv_bond_framer
  localparam logic [1:0] PHASE_START = 2'd0;
  localparam logic [1:0] PHASE_PASS = 2'd1;
  localparam logic [1:0] PHASE_PAD = 2'd2;
  localparam logic [1:0] PHASE_DROP = 2'd3;

  logic slot_pop;
  logic length_pop;
  logic length_in_range;

  hv_stream_if #(.DATA_W(SLOT_W)) framed ();
  hv_bond_flag_if flags ();

  assign length_in_range = length >= FRAME_LEN_W'(MIN_FRAME) && length <= FRAME_LEN_W'(MAX_FRAME);
  assign framed.tready = framed_tready;
  assign flags.room = flags_room;

  hv_bond_framer #(
      .SLOT_W(SLOT_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_valid     (slot_valid),
      .slot_data      (slot_data),
      .slot_last      (slot_last),
      .slot_pop       (slot_pop),
      .length_valid   (length_valid),
      .length         (length),
      .length_in_range(length_in_range),
      .length_pop     (length_pop),
      .framed         (framed),
      .flags          (flags)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // FIFO heads hold until popped
  logic past_rst_n_q;
  logic slot_held_q;
  logic [SLOT_W-1:0] held_data_q;
  logic held_last_q;
  logic length_held_q;
  logic [FRAME_LEN_W-1:0] held_length_q;

  always_ff @(posedge clk) begin
    past_rst_n_q  <= rst_n;
    slot_held_q   <= slot_valid && !slot_pop;
    held_data_q   <= slot_data;
    held_last_q   <= slot_last;
    length_held_q <= length_valid && !length_pop;
    held_length_q <= length;
  end

  // The flag FIFO's room falls only after a push, because the framer is its only source. It may
  // rise in any cycle, as the status merge pops.
  logic past_room_q;
  logic past_push_q;

  always_ff @(posedge clk) begin
    past_room_q <= flags_room;
    if (!rst_n) past_push_q <= 1'b0;
    else past_push_q <= flags.push;
  end

  always_comb begin
    if (started_q && past_rst_n_q && rst_n) begin
      if (slot_held_q) assume (slot_valid && slot_data == held_data_q && slot_last == held_last_q);
      if (length_held_q) assume (length_valid && length == held_length_q);
      if (past_room_q && !past_push_q) assume (flags_room);
    end
  end

  // Pair as the rules frame it, open from its start until all of its slots are emitted and the
  // lane's packet has ended
  logic emit;
  logic open_q;
  logic in_range_q;
  logic [FRAME_LEN_W-1:0] slots_q;
  logic [FRAME_LEN_W-1:0] sent_q;
  logic lane_done_q;

  logic pair_in_range;
  logic [FRAME_LEN_W-1:0] pair_slots;
  logic [FRAME_LEN_W-1:0] index;
  logic lane_done;
  logic expect_pass;
  logic expect_last;
  logic out_ready;
  logic [FRAME_LEN_W-1:0] sent_next;
  logic lane_done_next;

  assign emit = dut.emit;
  assign pair_in_range = length_pop ? length_in_range : in_range_q;
  assign pair_slots = length_pop ? (length_in_range ? length : FRAME_LEN_W'(1)) : slots_q;
  assign index = length_pop ? '0 : sent_q;
  assign lane_done = length_pop ? 1'b0 : lane_done_q;
  assign expect_pass = pair_in_range && !lane_done;
  assign expect_last = index == pair_slots - 1'b1;
  assign out_ready = !framed.tvalid || framed.tready;
  assign sent_next = index + FRAME_LEN_W'(emit);
  assign lane_done_next = lane_done || (slot_pop && slot_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      in_range_q <= 1'b0;
      slots_q <= '0;
      sent_q <= '0;
      lane_done_q <= 1'b0;
    end else if (open_q || length_pop) begin
      open_q <= !(sent_next == pair_slots && lane_done_next);
      in_range_q <= pair_in_range;
      slots_q <= pair_slots;
      sent_q <= sent_next;
      lane_done_q <= lane_done_next;
    end
  end

  // The previous cycle, for the output register
  logic past_emit_q;
  logic past_hold_q;
  logic past_pass_q;
  logic past_last_q;
  logic [SLOT_W-1:0] past_slot_q;
  logic [SLOT_W-1:0] past_tdata_q;
  logic past_tlast_q;

  always_ff @(posedge clk) begin
    past_emit_q  <= emit;
    past_hold_q  <= framed.tvalid && !framed.tready;
    past_pass_q  <= expect_pass;
    past_last_q  <= expect_last;
    past_slot_q  <= slot_data;
    past_tdata_q <= framed.tdata;
    past_tlast_q <= framed.tlast;
  end

  // Reachability, for the cover task
  always_comb begin
    if (rst_n) begin
      cover_early_pair : cover (flags.push && flags.flags.early);
      cover_missing_pair : cover (flags.push && flags.flags.missing);
      cover_exact_pair : cover (flags.push && pair_in_range && flags.flags == '0);
      cover_drop_ends : cover (slot_pop && !emit && slot_last);
      cover_out_of_range : cover (length_pop && !length_in_range);
      cover_back_to_back : cover (past_push_q && length_pop && length_in_range);
      cover_start_waits :
      cover (past_push_q && !open_q && length_valid && length_in_range && slot_valid && out_ready
          && !flags_room);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Handshakes
      if (started_q && past_rst_n_q) begin
        framed_holds :
        assert (!past_hold_q || (framed.tvalid && framed.tdata == past_tdata_q
            && framed.tlast == past_tlast_q));
        framed_loaded_by_emit : assert (framed.tvalid == (past_emit_q || past_hold_q));
        framed_last_on_final : assert (!past_emit_q || framed.tlast == past_last_q);
        framed_data_passed : assert (!past_emit_q || !past_pass_q || framed.tdata == past_slot_q);
        framed_padding_zero : assert (!past_emit_q || past_pass_q || framed.tdata == '0);
      end
      emit_needs_room : assert (!emit || out_ready);
      slot_pop_has_slot : assert (!slot_pop || slot_valid);
      length_pop_has_length : assert (!length_pop || length_valid);

      // Pairs
      start_between_pairs : assert (!length_pop || !open_q);
      start_emits : assert (!length_pop || emit);
      emit_in_pair : assert (!emit || open_q || length_pop);
      emit_within_pair : assert (!emit || index < pair_slots);

      // Lane slots, padding and drops
      emit_takes_lane_slot : assert (!emit || slot_pop == expect_pass);
      drop_after_pair :
      assert (!slot_pop || emit || (open_q && !length_pop && sent_q == slots_q && !lane_done_q));
      lane_stops_at_tlast : assert (!slot_pop || !lane_done);

      // Flags
      flags_once_per_pair : assert (flags.push == (emit && expect_last));
      flags_push_has_room : assert (!flags.push || flags_room);
      start_with_room : assert (!length_pop || flags_room);
      room_held_in_pair : assert (!open_q || sent_q >= slots_q || flags_room);
      flags_match_lane :
      assert (!flags.push || (flags.flags.early == (pair_in_range && lane_done)
          && flags.flags.missing == (pair_in_range && !lane_done && !slot_last)));

      // Progress
      start_progress :
      assert (open_q || !length_valid || !out_ready || !flags_room || (length_in_range
          && !slot_valid) || emit);
      // Inside a pair, the last slot included, the flag FIFO's room plays no part
      pass_progress :
      assert (!open_q || sent_q >= slots_q || (in_range_q && !lane_done_q && !slot_valid)
          || !out_ready || emit);
      drop_progress :
      assert (!open_q || sent_q != slots_q || lane_done_q || !slot_valid || slot_pop);

      // Invariants that make the proof inductive
      phase_start_closed : assert ((dut.phase_q == PHASE_START) == !open_q);
      phase_pass :
      assert (dut.phase_q != PHASE_PASS || (in_range_q && !lane_done_q && sent_q < slots_q
          && dut.remaining_q == slots_q - sent_q));
      phase_pad :
      assert (dut.phase_q != PHASE_PAD || (in_range_q && lane_done_q && sent_q < slots_q
          && dut.remaining_q == slots_q - sent_q));
      phase_drop : assert (dut.phase_q != PHASE_DROP || (sent_q == slots_q && !lane_done_q));
      pair_size :
      assert (!open_q || (in_range_q ? (slots_q >= FRAME_LEN_W'(MIN_FRAME)
          && slots_q <= FRAME_LEN_W'(MAX_FRAME)) : slots_q == FRAME_LEN_W'(1)));
      sent_within : assert (!open_q || sent_q <= slots_q);
      last_with_valid : assert (!framed.tlast || framed.tvalid);
    end
  end

endmodule
