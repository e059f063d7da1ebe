// Descriptor order, frame slots, buffer commands and the advance of the frame scheduler, as in its
// formal proofs
module hv_frame_sched_formal_checker
  import hv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        desc_accept,
    input logic      [      TAG_W-1:0] descriptor_tag,
    input logic      [FRAME_LEN_W-1:0] descriptor_length,
    input logic                        credit,
    input logic                        advance_next,
    input logic                        advance,
    input slot_tag_t                   tag,
    input logic                        take,
    input logic                        discard,
    input logic                        held_one,
    input logic                        held_two,
    input logic                        record_valid,
    input logic                        record_error,
    input logic      [      TAG_W-1:0] record_tag,
    input logic      [FRAME_LEN_W-1:0] record_length,
    input logic                        in_frame,
    input logic                        taking
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FRAME_LEN_W-1:0] length;
  } accepted_t;

  // Descriptors accepted and not yet started or marked
  accepted_t accepted[$];
  logic front_valid;
  accepted_t front;
  logic front_length_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      if (record_valid && accepted.size() != 0) void'(accepted.pop_front());
      if (desc_accept) accepted.push_back('{tag: descriptor_tag, length: descriptor_length});
    end
  end

  always_comb begin
    front_valid = accepted.size() != 0;
    front = front_valid ? accepted[0] : '0;
    front_length_ok = front.length >= FRAME_LEN_W'(MIN_FRAME)
        && front.length <= FRAME_LEN_W'(MAX_FRAME);
  end

  // Frame seen at the outputs: its last index and the index of its next slot
  logic open_q;
  logic [SLOT_INDEX_W-1:0] expected_q;
  logic [SLOT_INDEX_W-1:0] last_q;
  logic [SLOT_INDEX_W-1:0] frame_last;

  assign frame_last = tag.first ? SLOT_INDEX_W'(record_length - 1'b1) : last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      expected_q <= '0;
      last_q <= '0;
    end else if (advance && tag.valid) begin
      open_q <= !tag.last;
      expected_q <= tag.index + 1'b1;
      last_q <= frame_last;
    end
  end

  // Descriptor order
  one_event_per_descriptor :
  assert property (record_valid |-> front_valid && record_tag == front.tag)
  else
    $error(
        "frame start or marker with tag %h, oldest descriptor tag %h",
        $sampled(
            record_tag
        ),
        $sampled(
            front.tag
        )
    );

  start_or_marker :
  assert property (record_valid |-> advance && (tag.first && !tag.error && !record_error
      || tag.error && !tag.valid && record_error))
  else $error("record popped without exactly one frame start or error marker");

  start_or_marker_has_record :
  assert property (advance && (tag.first || tag.error) |-> record_valid)
  else $error("frame start or error marker without a descriptor");

  bad_length_marked :
  assert property (record_valid && !front_length_ok |-> record_error)
  else $error("descriptor with length %0d started a frame", $sampled(front.length));

  length_kept :
  assert property (record_valid && !record_error |-> record_length == front.length)
  else
    $error(
        "frame length %0d, descriptor length %0d", $sampled(record_length), $sampled(front.length)
    );

  // Frame slots
  first_opens :
  assert property (advance && tag.first |-> !open_q && tag.valid && tag.index == '0)
  else $error("first slot inside a frame or with index %0d", $sampled(tag.index));

  slot_in_frame :
  assert property (advance && tag.valid && !tag.first |-> open_q)
  else $error("frame slot outside a frame");

  index_counts :
  assert property (advance && tag.valid && !tag.first |-> tag.index == expected_q)
  else $error("slot index %0d, expected %0d", $sampled(tag.index), $sampled(expected_q));

  last_at_end :
  assert property (advance && tag.valid |-> tag.last == (tag.index == frame_last))
  else $error("last flag wrong at index %0d", $sampled(tag.index));

  status_on_last :
  assert property (advance && (tag.tlast_early || tag.tlast_missing) |-> tag.last)
  else $error("tlast status outside the last slot");

  // Buffer commands
  take_or_discard :
  assert property (!(take && discard))
  else $error("slot taken and discarded at once");

  take_only_frame_slot :
  assert property (take |-> advance && tag.valid && !tag.error)
  else $error("slot taken outside a frame slot");

  // Advance
  waiting_slot_taken :
  assert property (taking && credit && (take || discard ? held_two : held_one)
      |=> advance && take && tag.valid && !tag.first)
  else $error("a waiting frame slot was not taken with credit");

  between_frames_advance :
  assert property (!in_frame && credit |=> advance)
  else $error("no advance between frames although credit allows it");

  advance_needs_credit :
  assert property (advance_next |-> credit)
  else $error("advance without credit");

endmodule
