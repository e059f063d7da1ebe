// Decoder frame scheduler: descriptor queue, frame records and the global advance.
// Descriptors are stamped with the active bank as they enter the queue, and hv_desc_prep turns them
// into frame records ahead of launch. Each cycle we decide the next advance from registered state
// only, and what it carries: the next LLR slot, a pad, an error marker or an empty slot. We also
// tell the ingress which buffered slots to drop while we resynchronize on llr_tlast.
module hv_frame_sched
  import hv_pkg::*;
#(
    parameter bit SHORTENING_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic              desc_tvalid,
    output logic              desc_tready,
    input  logic [DESC_W-1:0] desc_tdata,

    hv_table_if.requester profile_table,
    hv_bank_if.owner bank,
    hv_ingress_if.scheduler ingress,
    hv_flow_if.scheduler flow,

    output logic advance
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned RECORD_DEPTH = 2;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  typedef struct packed {
    frame_record_t record;
    logic [SLOT_SYMBOLS-1:0] boundary;
    logic [SLOT_SYMBOLS-1:0] information;
  } prepared_t;

  // Descriptor queue
  stamped_descriptor_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic copied;
  logic [BANK_W-1:0] copied_stamp;

  hv_desc_queue desc_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .desc_tvalid (desc_tvalid),
      .desc_tready (desc_tready),
      .desc_tdata  (desc_tdata),
      .bank        (bank),
      .head_valid  (queue_valid),
      .head        (queue_head),
      .pop         (queue_pop),
      .copied      (copied),
      .copied_stamp(copied_stamp)
  );

  // Record preparation
  descriptor_t prep_descriptor;
  logic record_push;
  logic record_full;
  logic record_empty;
  logic record_pop;
  logic [RECORD_COUNT_W-1:0] unused_record_count;
  prepared_t prepared;
  prepared_t next_record;

  always_comb begin
    prep_descriptor = '0;
    prep_descriptor.shorten = queue_head.shorten;
    prep_descriptor.length = queue_head.length;
    prep_descriptor.profile = queue_head.profile;
    prep_descriptor.tag = queue_head.tag;
  end

  hv_desc_prep #(
      .SHORTENING_EN(SHORTENING_EN)
  ) prep (
      .clk               (clk),
      .rst_n             (rst_n),
      .descriptor_valid  (queue_valid),
      .descriptor        (prep_descriptor),
      .descriptor_stamp  (queue_head.stamp),
      .descriptor_pop    (queue_pop),
      .profile_table     (profile_table),
      .copied            (copied),
      .copied_stamp      (copied_stamp),
      .record_push       (record_push),
      .record_room       (!record_full),
      .record            (prepared.record),
      .record_boundary   (prepared.boundary),
      .record_information(prepared.information)
  );

  hv_fifo #(
      .WIDTH($bits(prepared_t)),
      .DEPTH(RECORD_DEPTH)
  ) record_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(prepared),
      .pop      (record_pop),
      .pop_data (next_record),
      .full     (record_full),
      .empty    (record_empty),
      .count    (unused_record_count)
  );

  // Slot commands, registered
  logic advance_q;
  logic take_q;
  logic discard_q;
  slot_tag_t tag_q;
  logic [SLOT_SYMBOLS-1:0] forced_q;
  logic record_valid_q;

  // Frame walk: between frames, taking a frame's LLR slots, padding it after an early tlast, or
  // dropping LLR slots through the next tlast
  typedef enum logic [1:0] {
    WALK_BETWEEN,
    WALK_FRAME,
    WALK_PADDING,
    WALK_DISCARDING
  } walk_state_e;

  walk_state_e walk_q;
  walk_state_e walk_next;
  logic [SLOT_INDEX_W-1:0] next_index_q;
  logic [SLOT_INDEX_W-1:0] last_index_q;
  logic [SLOT_INDEX_W-1:0] frame_forced_slot_q;
  logic [SLOT_SYMBOLS-1:0] frame_boundary_q;
  logic [SLOT_SYMBOLS-1:0] frame_information_q;

  // Buffer head for the next advance, after this cycle's pop. A record is never popped in the cycle
  // before a start, so the record queue head needs no such correction.
  logic popping;
  logic slot_ready;
  logic slot_last;
  logic record_ready;

  assign popping = take_q || discard_q;
  assign slot_ready = popping ? ingress.held_two : ingress.held_one;
  assign slot_last = popping ? ingress.second_last : ingress.head_last;
  assign record_ready = !record_empty;

  // Next advance
  logic starting;
  logic launch;
  logic marker;
  logic frame_take;
  logic frame_pad;
  logic at_last;
  logic discard_next;
  logic advance_next;

  assign starting = walk_q == WALK_BETWEEN && record_ready && flow.credit;
  assign launch = starting && !next_record.record.error && slot_ready;
  assign marker = starting && next_record.record.error;
  assign frame_take = walk_q == WALK_FRAME && slot_ready && flow.credit;
  assign frame_pad = walk_q == WALK_PADDING && flow.credit;
  assign at_last = next_index_q == last_index_q;
  assign discard_next = walk_q == WALK_DISCARDING && slot_ready;
  assign advance_next = flow.credit && (walk_q != WALK_FRAME || slot_ready);

  // Tag and forced positions of the next slot
  slot_tag_t tag_next;
  logic [SLOT_SYMBOLS-1:0] forced_next;

  always_comb begin
    tag_next = '0;
    tag_next.valid = launch || frame_take || frame_pad;
    tag_next.first = launch;
    tag_next.last = (frame_take || frame_pad) && at_last;
    tag_next.error = marker;
    tag_next.tlast_early = frame_pad && at_last;
    tag_next.tlast_missing = frame_take && at_last && !slot_last;
    tag_next.index = frame_take || frame_pad ? next_index_q : '0;
  end

  always_comb begin
    forced_next = '0;
    if (launch) begin
      if (next_record.record.forced_slot == '0) begin
        forced_next = next_record.boundary;
      end
    end else if (frame_take || frame_pad) begin
      if (next_index_q > frame_forced_slot_q) begin
        forced_next = frame_information_q;
      end else if (next_index_q == frame_forced_slot_q) begin
        forced_next = frame_boundary_q;
      end
    end
  end

  // Command registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      take_q <= 1'b0;
      discard_q <= 1'b0;
      tag_q <= '0;
      record_valid_q <= 1'b0;
    end else begin
      advance_q <= advance_next;
      take_q <= launch || frame_take;
      discard_q <= discard_next;
      tag_q <= tag_next;
      record_valid_q <= launch || marker;
    end
  end

  always_ff @(posedge clk) begin
    forced_q <= forced_next;
  end

  // Frame state after the next advance. An early tlast starts the pads, and a last slot without
  // tlast starts the discard.
  always_comb begin
    walk_next = walk_q;
    if (launch) begin
      walk_next = slot_last ? WALK_PADDING : WALK_FRAME;
    end else if (frame_take) begin
      if (at_last) begin
        walk_next = slot_last ? WALK_BETWEEN : WALK_DISCARDING;
      end else if (slot_last) begin
        walk_next = WALK_PADDING;
      end
    end else if (frame_pad && at_last) begin
      walk_next = WALK_BETWEEN;
    end else if (marker) begin
      walk_next = WALK_DISCARDING;
    end else if (discard_next && slot_last) begin
      walk_next = WALK_BETWEEN;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q <= WALK_BETWEEN;
      next_index_q <= '0;
      last_index_q <= '0;
    end else begin
      walk_q <= walk_next;
      if (launch) begin
        next_index_q <= SLOT_INDEX_W'(1);
        last_index_q <= SLOT_INDEX_W'(next_record.record.length - 1'b1);
      end else if (frame_take || frame_pad) begin
        next_index_q <= next_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      frame_forced_slot_q <= next_record.record.forced_slot;
      frame_boundary_q <= next_record.boundary;
      frame_information_q <= next_record.information;
    end
  end

  // Frame numbers, counted over the frames that carry a record into the chain. An error marker
  // takes none and carries zero.
  frame_number_t frame_number_q;
  frame_record_t chain_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_number_q <= '0;
    end else if (record_valid_q && !next_record.record.error) begin
      frame_number_q <= frame_number_q + 1'b1;
    end
  end

  always_comb begin
    chain_record = next_record.record;
    chain_record.number = next_record.record.error ? '0 : frame_number_q;
  end

  // Outputs
  assign record_pop = record_valid_q;

  assign ingress.pop_next = launch || frame_take || discard_next;
  assign ingress.take = take_q;
  assign ingress.discard = discard_q;
  assign ingress.tag = tag_q;
  assign ingress.forced = forced_q;
  assign ingress.record_valid = record_valid_q;
  assign ingress.record = chain_record;

  assign flow.advance_next = advance_next;
  assign advance = advance_q;

endmodule
