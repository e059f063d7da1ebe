// Formal harness of hv_frame_sched with hv_desc_prep and the input buffer of hv_llr_ingress:
// descriptor order, frame slots, buffer commands and the advance
module hv_frame_sched_formal
  import hv_pkg::*;
#(
    // 0: descriptor order, 1: frame slots and buffer commands, 2: advance
    parameter  int unsigned PROOF  = 0,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      desc_tvalid,
    input logic     [    DESC_W-1:0] desc_tdata,
    input logic                      enabled,
    input profile_t                  compiled,
    input logic     [    BANK_W-1:0] active,
    input logic                      credit,
    input logic                      llr_tvalid,
    input logic     [LLR_SLOT_W-1:0] llr_tdata,
    input logic                      llr_tlast,
    // Marks the accepted descriptor to track
    input logic                      track
);

  localparam int unsigned OPEN_W = 5;

  // Record queue entry of hv_frame_sched
  typedef struct packed {
    frame_record_t record;
    logic [SLOT_SYMBOLS-1:0] boundary;
    logic [SLOT_SYMBOLS-1:0] information;
  } prepared_t;

  // Frame walk and preparation states
  localparam logic [1:0] WALK_BETWEEN = 2'd0;
  localparam logic [1:0] WALK_FRAME = 2'd1;
  localparam logic [1:0] WALK_PADDING = 2'd2;
  localparam logic [2:0] PREP_IDLE = 3'd0;
  localparam logic [2:0] PREP_DIVIDE = 3'd6;

  logic desc_tready;
  logic llr_tready;
  logic advance;

  hv_table_if profile_table ();
  hv_bank_if bank ();
  hv_ingress_if ingress ();
  hv_flow_if flow ();
  hv_slot_if chain_in ();
  hv_channel_if channel ();

  // Lookups answer in the next cycle, like the compiled store
  logic response_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= profile_table.request;
  end

  assign profile_table.response_valid = response_valid_q;
  assign profile_table.enabled = enabled;
  assign profile_table.compiled = compiled;
  assign bank.active = active;
  assign flow.credit = credit;

  hv_frame_sched dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_tvalid  (desc_tvalid),
      .desc_tready  (desc_tready),
      .desc_tdata   (desc_tdata),
      .profile_table(profile_table),
      .bank         (bank),
      .ingress      (ingress),
      .flow         (flow),
      .advance      (advance)
  );

  hv_llr_ingress #(
      .STATS_EN(1'b0)
  ) llr_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata (llr_tdata),
      .llr_tlast (llr_tlast),
      .control   (ingress),
      .flow      (flow),
      .chain_in  (chain_in),
      .channel   (channel)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  descriptor_t incoming;
  logic accept;
  slot_tag_t tag;
  logic start;
  logic marker;
  logic event_valid;

  assign incoming = desc_tdata;
  assign accept = desc_tvalid && desc_tready;
  assign tag = ingress.tag;
  assign start = advance && tag.first;
  assign marker = advance && tag.error;
  assign event_valid = rst_n && ingress.record_valid;

  // Waiting slot for the next advance, after this cycle's pop
  logic popping;
  logic slot_waiting;

  assign popping = ingress.take || ingress.discard;
  assign slot_waiting = popping ? ingress.held_two : ingress.held_one;

  logic in_frame;
  logic taking;

  assign in_frame = dut.walk_q == WALK_FRAME || dut.walk_q == WALK_PADDING;
  assign taking   = dut.walk_q == WALK_FRAME;

  function automatic logic length_in_range(logic [FRAME_LEN_W-1:0] length);
    return length >= FRAME_LEN_W'(MIN_FRAME) && length <= FRAME_LEN_W'(MAX_FRAME);
  endfunction

  // Invariants of the two FIFOs
  localparam int unsigned QUEUE_POINTER_W = $clog2(DESC_FIFO_DEPTH);

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (dut.desc_queue.descriptor_queue.write_pointer - dut.desc_queue.descriptor_queue.read_pointer
          == QUEUE_POINTER_W'(dut.desc_queue.queue_count));
      queue_count_in_range : assert (32'(dut.desc_queue.queue_count) <= DESC_FIFO_DEPTH);
      queue_ready :
      assert (dut.desc_queue.desc_ready_q == (32'(dut.desc_queue.queue_count) < DESC_FIFO_DEPTH));
      record_pointers :
      assert (dut.record_queue.write_pointer - dut.record_queue.read_pointer
          == 1'(dut.unused_record_count));
      record_count_in_range : assert (dut.unused_record_count <= 2'd2);
      record_pop_in_frame : assert (!ingress.record_valid || dut.walk_q != WALK_BETWEEN);
      prep_length_checked :
      assert (dut.prep.state_q < PREP_DIVIDE || dut.prep.error_q || dut.prep.length_ok);
      take_in_advance : assert (!ingress.take || advance);
      buffer_count_in_range : assert (llr_ingress.count <= 2'd2);
      buffer_pop_ready : assert (!popping || llr_ingress.count != '0);
      buffer_held :
      assert (ingress.held_one == (llr_ingress.count != '0)
          && ingress.held_two == (llr_ingress.count == 2'd2));
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_record_entry
    prepared_t stored;
    logic offset;

    assign stored = dut.record_queue.g_flops.storage[entry];
    assign offset = 1'(entry) - dut.record_queue.read_pointer;

    always_comb begin
      if (rst_n) begin
        record_length_checked :
        assert (32'(offset) >= 32'(dut.unused_record_count)
            || stored.record.error
            || length_in_range(
            stored.record.length
        ));
      end
    end
  end

  if (PROOF == 0) begin : g_order
    // Descriptors accepted and not yet started or marked
    logic [OPEN_W-1:0] open_q;

    always_ff @(posedge clk) begin
      if (!rst_n) open_q <= '0;
      else open_q <= open_q + OPEN_W'(accept) - OPEN_W'(event_valid);
    end

    logic tracked_q;
    logic [OPEN_W-1:0] ahead_q;
    logic [TAG_W-1:0] tracked_tag_q;
    logic [FRAME_LEN_W-1:0] tracked_length_q;
    logic tracked_event;

    assign tracked_event = tracked_q && event_valid && ahead_q == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tracked_q <= 1'b0;
        ahead_q   <= '0;
      end else if (!tracked_q && accept && track) begin
        tracked_q <= 1'b1;
        ahead_q <= open_q - OPEN_W'(event_valid);
        tracked_tag_q <= incoming.tag;
        tracked_length_q <= incoming.length;
      end else if (tracked_event) begin
        tracked_q <= 1'b0;
      end else if (tracked_q && event_valid) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end

    logic length_ok;

    assign length_ok = tracked_length_q >= FRAME_LEN_W'(MIN_FRAME)
        && tracked_length_q <= FRAME_LEN_W'(MAX_FRAME);

    // Where the tracked descriptor is, oldest first: record queue, preparation, descriptor queue
    localparam int unsigned RECORD_POINTER_W = 1;

    logic busy;
    logic [OPEN_W-1:0] records;
    logic [OPEN_W-1:0] prepared;
    logic [OPEN_W-1:0] queued;
    logic [TAG_W-1:0] located_tag;
    logic [FRAME_LEN_W-1:0] located_length;
    logic located_error;

    assign busy = dut.prep.state_q != PREP_IDLE;
    assign records = OPEN_W'(dut.unused_record_count);
    assign prepared = records + OPEN_W'(busy);
    assign queued = prepared + OPEN_W'(dut.desc_queue.queue_count);

    always_comb begin
      prepared_t record_entry;
      stamped_descriptor_t queue_entry;
      record_entry = dut.record_queue.g_flops.storage[dut.record_queue.read_pointer
          + RECORD_POINTER_W'(ahead_q)];
      queue_entry = dut.desc_queue.descriptor_queue.g_flops.storage[dut.desc_queue.descriptor_queue.read_pointer
          + QUEUE_POINTER_W'(ahead_q - prepared)];
      located_error = 1'b0;
      if (ahead_q < records) begin
        located_tag = record_entry.record.tag;
        located_length = record_entry.record.error ? tracked_length_q : record_entry.record.length;
        located_error = record_entry.record.error;
      end else if (ahead_q < prepared) begin
        located_tag = dut.prep.descriptor_q.tag;
        located_length = dut.prep.descriptor_q.length;
        located_error = 1'b0;
      end else begin
        located_tag = queue_entry.tag;
        located_length = queue_entry.length;
      end
    end

    always_comb begin
      if (rst_n) begin
        open_counted : assert (open_q == queued);
        tracked_inside : assert (!tracked_q || ahead_q < open_q);
        tracked_located :
        assert (!tracked_q || located_tag == tracked_tag_q && located_length == tracked_length_q);
        tracked_in_order : assert (!tracked_event || ingress.record.tag == tracked_tag_q);
        start_or_marker :
        assert (!event_valid || advance && (tag.first && !tag.error && !ingress.record.error
            || tag.error && !tag.valid && ingress.record.error));
        start_or_marker_has_record : assert (!(start || marker) || event_valid);
        bad_length_marked : assert (!tracked_event || length_ok || ingress.record.error);
        length_kept :
        assert (!tracked_event || ingress.record.error
            || ingress.record.length == tracked_length_q);
        tracked_refusal_located :
        assert (!tracked_q || length_ok || ahead_q >= records || located_error);
      end
    end
  end

  if (PROOF == 1) begin : g_slots
    // Frame seen at the outputs: its length and the index of its next slot
    logic open_q;
    logic [SLOT_INDEX_W-1:0] expected_q;
    logic [SLOT_INDEX_W-1:0] last_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        expected_q <= '0;
      end else if (advance && tag.valid) begin
        open_q <= !tag.last;
        expected_q <= tag.index + 1'b1;
        if (tag.first) last_q <= SLOT_INDEX_W'(ingress.record.length - 1'b1);
      end
    end

    always_comb begin
      if (rst_n) begin
        first_opens : assert (!(advance && tag.first) || !open_q && tag.valid && tag.index == '0);
        slot_in_frame : assert (!(advance && tag.valid && !tag.first) || open_q);
        index_counts : assert (!(advance && tag.valid && !tag.first) || tag.index == expected_q);
        last_at_end :
        assert (!(advance && tag.valid) || tag.last == ((tag.first ? SLOT_INDEX_W'(
            ingress.record.length - 1'b1
        ) : last_q) == tag.index));
        frame_length_legal :
        assert (!(advance && tag.first) || ingress.record.length >= FRAME_LEN_W'(MIN_FRAME)
            && ingress.record.length <= FRAME_LEN_W'(MAX_FRAME));
        status_on_last : assert (!(advance && (tag.tlast_early || tag.tlast_missing)) || tag.last);
        take_or_discard : assert (!(ingress.take && ingress.discard));
        take_only_frame_slot : assert (!ingress.take || tag.valid && !tag.error);
      end
    end

    // The frame state after the slot of this cycle's advance matches the walk. These invariants
    // make the proof inductive.
    logic pending;
    logic open_after;
    logic [SLOT_INDEX_W-1:0] expected_after;
    logic [SLOT_INDEX_W-1:0] last_after;

    assign pending = advance && tag.valid;
    assign open_after = pending ? !tag.last : open_q;
    assign expected_after = pending ? tag.index + 1'b1 : expected_q;
    assign last_after = pending && tag.first ? SLOT_INDEX_W'(ingress.record.length - 1'b1) : last_q;

    always_comb begin
      if (rst_n) begin
        valid_in_advance : assert (!tag.valid || advance);
        first_is_valid : assert (!tag.first || tag.valid && !tag.last && tag.index == '0);
        last_is_valid : assert (!tag.last || tag.valid);
        first_with_record : assert (tag.first == (ingress.record_valid && !ingress.record.error));
        open_matches_walk : assert (open_after == in_frame);
        index_matches_walk :
        assert (!in_frame || expected_after == dut.next_index_q && last_after == dut.last_index_q);
        index_before_last :
        assert (!in_frame || dut.next_index_q <= dut.last_index_q && dut.next_index_q != '0);
        open_frame_legal :
        assert (!open_q || last_q >= SLOT_INDEX_W'(MIN_FRAME - 1) && expected_q <= last_q
            && expected_q != '0);
      end
    end
  end

  if (PROOF == 2) begin : g_advance
    // The next cycle's advance and pop are decided in this one
    logic frame_slot_q;
    logic between_credit_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frame_slot_q <= 1'b0;
        between_credit_q <= 1'b0;
      end else begin
        frame_slot_q <= taking && credit && slot_waiting;
        between_credit_q <= !in_frame && credit;
      end
    end

    always_comb begin
      if (rst_n) begin
        waiting_slot_taken :
        assert (!frame_slot_q || advance && ingress.take && tag.valid && !tag.first);
        between_frames_advance : assert (!between_credit_q || advance);
        advance_needs_credit : assert (!flow.advance_next || credit);
      end
    end
  end

endmodule
