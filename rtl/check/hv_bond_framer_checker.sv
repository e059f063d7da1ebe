// Assertions bound to hv_bond_framer, and the SVA twins of its proof
module hv_bond_framer_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter int unsigned SLOT_W = LLR_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    input logic              slot_valid,
    input logic [SLOT_W-1:0] slot_data,
    input logic              slot_last,
    input logic              slot_pop,

    input logic                   length_valid,
    input logic [FRAME_LEN_W-1:0] length,
    input logic                   length_in_range,
    input logic                   length_pop,

    input logic emit,

    input logic              framed_tvalid,
    input logic              framed_tready,
    input logic [SLOT_W-1:0] framed_tdata,
    input logic              framed_tlast,

    input logic        flags_push,
    input lane_flags_t flags_flags,
    input logic        flags_room
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Pair as the rules frame it: open from its start until all of its slots are emitted and the
  // lane's packet has ended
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

  assign pair_in_range = length_pop ? length_in_range : in_range_q;
  assign pair_slots = length_pop ? (length_in_range ? length : FRAME_LEN_W'(1)) : slots_q;
  assign index = length_pop ? '0 : sent_q;
  assign lane_done = length_pop ? 1'b0 : lane_done_q;
  assign expect_pass = pair_in_range && !lane_done;
  assign expect_last = index == pair_slots - 1'b1;
  assign out_ready = !framed_tvalid || framed_tready;

  logic [FRAME_LEN_W-1:0] sent_next;
  logic lane_done_next;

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

  // Handshakes
  framed_holds :
  assert property (framed_tvalid && !framed_tready |=> framed_tvalid && $stable(
      {framed_tdata, framed_tlast}
  ))
  else $error("framed slot changed before its transfer");

  framed_loaded_by_emit :
  assert property ($past(
      rst_n
  ) |-> framed_tvalid == ($past(
      emit
  ) || $past(
      framed_tvalid && !framed_tready
  )))
  else $error("framed tvalid without an emitted slot");

  emit_needs_room :
  assert property (emit |-> out_ready)
  else $error("slot emitted over a waiting one");

  slot_pop_has_slot :
  assert property (slot_pop |-> slot_valid)
  else $error("pop from an empty deskew FIFO");

  length_pop_has_length :
  assert property (length_pop |-> length_valid)
  else $error("pop from an empty length FIFO");

  // Pairs
  start_between_pairs :
  assert property (length_pop |-> !open_q)
  else $error("pair started before the previous one ended");

  start_emits :
  assert property (length_pop |-> emit)
  else $error("pair started without its first slot");

  emit_in_pair :
  assert property (emit |-> open_q || length_pop)
  else $error("slot emitted outside a pair");

  emit_within_pair :
  assert property (emit |-> index < pair_slots)
  else $error("more slots than the pair's N");

  framed_last_on_final :
  assert property (emit |=> framed_tlast == $past(expect_last))
  else $error("framed tlast not on the pair's last slot");

  // Lane slots and padding
  emit_takes_lane_slot :
  assert property (emit |-> slot_pop == expect_pass)
  else $error("slot emitted %s a lane slot", expect_pass ? "without" : "with");

  framed_data_passed :
  assert property (emit && expect_pass |=> framed_tdata == $past(slot_data))
  else $error("framed slot differs from the lane's slot");

  framed_padding_zero :
  assert property (emit && !expect_pass |=> framed_tdata == '0)
  else $error("padding slot not zero");

  drop_after_pair :
  assert property (slot_pop && !emit |-> open_q && !length_pop && sent_q == slots_q && !lane_done_q)
  else $error("lane slot dropped outside a pair's drop");

  lane_stops_at_tlast :
  assert property (slot_pop |-> !lane_done)
  else $error("lane slot taken past the packet's tlast");

  // Flags
  flags_once_per_pair :
  assert property (flags_push == (emit && expect_last))
  else $error("flags pushed other than with the pair's last slot");

  flags_push_has_room :
  assert property (flags_push |-> flags_room)
  else $error("flags pushed into a full flag FIFO");

  start_with_room :
  assert property (length_pop |-> flags_room)
  else $error("pair started without room for its flags");

  // Only this framer pushes its flag FIFO, so the room taken at a pair's start holds to its end
  room_held_in_pair :
  assert property (open_q && sent_q < slots_q |-> flags_room)
  else $error("flag FIFO filled while a pair's slots were still to come");

  flags_match_lane :
  assert property (flags_push |-> flags_flags.early == (pair_in_range && lane_done)
      && flags_flags.missing == (pair_in_range && !lane_done && !slot_last))
  else $error("pair flags %b do not match the lane", flags_flags);

  // Progress: with room downstream and the input at hand, the framer moves in every cycle
  start_progress :
  assert property (!open_q && length_valid && out_ready && flags_room && (!length_in_range ||
      slot_valid) |-> emit)
  else $error("pair ready to start but not started");

  // Inside a pair the flag FIFO's room plays no part, so the framer never waits for it there
  pass_progress :
  assert property (open_q && sent_q < slots_q && (!(in_range_q && !lane_done_q) || slot_valid)
      && out_ready |-> emit)
  else $error("slot ready to go but not emitted");

  drop_progress :
  assert property (open_q && sent_q == slots_q && !lane_done_q && slot_valid |-> slot_pop)
  else $error("lane slot waiting to be dropped");

endmodule
