// Formal harness of hv_enc_desc: each accepted descriptor leaves as exactly one record, in order,
// no queue overflows, and its stamp keeps its bank in use until its profile is copied
module hv_enc_desc_formal
  import hv_pkg::*;
  import hv_enc_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     desc_tvalid,
    input descriptor_t              desc_tdata,
    input logic                     record_pop,
    input logic                     enabled,
    input profile_t                 compiled,
    input logic        [BANK_W-1:0] active,
    // Marks the accepted descriptor to track
    input logic                     track
);

  localparam int unsigned OPEN_W = 5;

  // Record queue depth of hv_enc_desc
  localparam int unsigned RECORD_DEPTH = 4;

  logic desc_tready;
  logic record_valid;
  enc_record_t record;

  hv_table_if profiles ();
  hv_bank_if bank ();

  // Lookups answer in the next cycle, like the compiled store
  logic response_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= profiles.request;
  end

  assign profiles.response_valid = response_valid_q;
  assign profiles.enabled = enabled;
  assign profiles.compiled = compiled;
  assign bank.active = active;

  hv_enc_desc dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .desc_tvalid (desc_tvalid),
      .desc_tready (desc_tready),
      .desc_tdata  (desc_tdata),
      .profiles    (profiles),
      .bank        (bank),
      .record_valid(record_valid),
      .record      (record),
      .record_pop  (record_pop)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The frame walk pops only a record that is there
  always_comb begin
    if (record_pop) assume (record_valid);
  end

  logic accept;
  logic pop;

  assign accept = desc_tvalid && desc_tready;
  assign pop = rst_n && record_pop;

  // Descriptors accepted and not yet popped as records, and not yet looked up
  logic lookup;
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] unread_q;

  assign lookup = dut.lookup_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= '0;
      unread_q <= '0;
    end else begin
      open_q   <= open_q + OPEN_W'(accept) - OPEN_W'(pop);
      unread_q <= unread_q + OPEN_W'(accept) - OPEN_W'(lookup);
    end
  end

  // Tracked descriptor
  logic tracked_q;
  logic [OPEN_W-1:0] ahead_q;
  logic [TAG_W-1:0] tracked_tag_q;
  logic [FRAME_LEN_W-1:0] tracked_length_q;
  logic [BANK_W-1:0] tracked_stamp_q;
  logic stamped_q;
  logic [OPEN_W-1:0] unread_ahead_q;
  logic tracked_pop;
  logic tracked_lookup;

  assign tracked_pop = tracked_q && pop && ahead_q == '0;
  assign tracked_lookup = stamped_q && lookup && unread_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q <= '0;
      stamped_q <= 1'b0;
      unread_ahead_q <= '0;
    end else if (!tracked_q && accept && track) begin
      tracked_q <= 1'b1;
      ahead_q <= open_q - OPEN_W'(pop);
      tracked_tag_q <= desc_tdata.tag;
      tracked_length_q <= desc_tdata.length;
      tracked_stamp_q <= active;
      stamped_q <= 1'b1;
      unread_ahead_q <= unread_q - OPEN_W'(lookup);
    end else begin
      if (tracked_pop) tracked_q <= 1'b0;
      else if (tracked_q && pop) ahead_q <= ahead_q - 1'b1;
      if (tracked_lookup) stamped_q <= 1'b0;
      else if (stamped_q && lookup) unread_ahead_q <= unread_ahead_q - 1'b1;
    end
  end

  // Stamps come in use only for the bank active in the cycle before
  logic [BANK_W-1:0] active_q;
  logic [ BANKS-1:0] in_use_q;
  logic              running_q = 1'b0;

  always_ff @(posedge clk) begin
    running_q <= started_q && rst_n;
    active_q  <= active;
    in_use_q  <= bank.in_use;
  end

  logic length_ok;

  assign length_ok = tracked_length_q >= FRAME_LEN_W'(MIN_FRAME)
      && tracked_length_q <= FRAME_LEN_W'(MAX_FRAME);

  // Invariants of the two FIFOs and of the stamp counts, which make the proofs inductive
  localparam int unsigned QUEUE_POINTER_W = $clog2(DESC_FIFO_DEPTH);
  localparam int unsigned RECORD_POINTER_W = $clog2(RECORD_DEPTH);
  localparam int unsigned STAMP_COUNT_W = $clog2(DESC_FIFO_DEPTH + 2);

  logic [BANKS-1:0][STAMP_COUNT_W-1:0] queued_stamps;

  always_comb begin
    queued_stamps = '0;
    for (int unsigned entry = 0; entry < DESC_FIFO_DEPTH; entry++) begin
      logic [QUEUE_POINTER_W-1:0] address;
      stamped_descriptor_t entry_word;
      address = dut.desc_queue.descriptor_queue.read_pointer + QUEUE_POINTER_W'(entry);
      if (entry < 32'(dut.desc_queue.queue_count)) begin
        entry_word = dut.desc_queue.descriptor_queue.g_flops.storage[address];
        for (int b = 0; b < BANKS; b++) begin
          if (entry_word.stamp == BANK_W'(b)) queued_stamps[b] = queued_stamps[b] + 1'b1;
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (dut.lookup_valid_q && dut.lookup_q.stamp == BANK_W'(b)) begin
        queued_stamps[b] = queued_stamps[b] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (dut.desc_queue.descriptor_queue.write_pointer - dut.desc_queue.descriptor_queue.read_pointer
          == QUEUE_POINTER_W'(dut.desc_queue.queue_count));
      queue_count_in_range : assert (32'(dut.desc_queue.queue_count) <= DESC_FIFO_DEPTH);
      record_count_in_range : assert (32'(dut.record_count) <= RECORD_DEPTH);
      queue_ready :
      assert (dut.desc_queue.desc_ready_q == (32'(dut.desc_queue.queue_count) < DESC_FIFO_DEPTH));
      record_pointers :
      assert (dut.record_queue.write_pointer - dut.record_queue.read_pointer
          == RECORD_POINTER_W'(dut.record_count));
      records_committed : assert (32'(dut.committed) <= RECORD_DEPTH);
      stamps_counted : assert (dut.desc_queue.stamp_count_q == queued_stamps);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_in_use
    always_comb begin
      if (rst_n) begin
        in_use_counted :
        assert (dut.desc_queue.in_use_q[b] == (dut.desc_queue.stamp_count_q[b] != '0));
      end
    end
  end

  // Where the tracked descriptor is, oldest first: record queue, validation, profile copy,
  // lookup, descriptor queue. These invariants make the proof inductive.
  function automatic logic length_in_range(logic [FRAME_LEN_W-1:0] length);
    return length >= FRAME_LEN_W'(MIN_FRAME) && length <= FRAME_LEN_W'(MAX_FRAME);
  endfunction

  logic [OPEN_W-1:0] records;
  logic [OPEN_W-1:0] checked;
  logic [OPEN_W-1:0] measured;
  logic [OPEN_W-1:0] looked_up;
  logic [OPEN_W-1:0] queued;
  logic located;
  logic [TAG_W-1:0] located_tag;
  logic [FRAME_LEN_W-1:0] located_length;
  logic [BANK_W-1:0] located_stamp;
  logic located_refused;
  logic located_has_stamp;

  assign records = OPEN_W'(dut.record_count);
  assign checked = records + OPEN_W'(dut.check_valid_q);
  assign measured = checked + OPEN_W'(dut.measure_valid_q);
  assign looked_up = measured + OPEN_W'(dut.lookup_valid_q);
  assign queued = looked_up + OPEN_W'(dut.desc_queue.queue_count);

  always_comb begin
    enc_record_t record_entry;
    stamped_descriptor_t queue_entry;
    record_entry = dut.record_queue.g_flops.storage[dut.record_queue.read_pointer
          + RECORD_POINTER_W'(ahead_q)];
    queue_entry = dut.desc_queue.descriptor_queue.g_flops.storage[dut.desc_queue.descriptor_queue.read_pointer
          + QUEUE_POINTER_W'(ahead_q - looked_up)];
    located = 1'b1;
    located_has_stamp = 1'b0;
    located_stamp = '0;
    located_refused = 1'b0;
    if (ahead_q < records) begin
      located_tag = record_entry.tag;
      located_length = record_entry.error ? tracked_length_q : record_entry.length;
      located_refused = record_entry.error;
    end else if (ahead_q < checked) begin
      located_tag = dut.check_tag_q;
      located_length = dut.check_length_q;
      located_refused = !dut.check_length_ok_q;
    end else if (ahead_q < measured) begin
      located_tag = dut.measure_tag_q;
      located_length = dut.measure_length_q;
      located_refused = !dut.measure_length_ok_q;
    end else if (ahead_q < looked_up) begin
      located_tag = dut.lookup_q.tag;
      located_length = dut.lookup_q.length;
      located_stamp = dut.lookup_q.stamp;
      located_has_stamp = 1'b1;
      located_refused = !length_in_range(dut.lookup_q.length);
    end else begin
      located_tag = queue_entry.tag;
      located_length = queue_entry.length;
      located_stamp = queue_entry.stamp;
      located_has_stamp = 1'b1;
      located_refused = !length_in_range(queue_entry.length);
      located = ahead_q < queued;
    end
  end

  always_comb begin
    if (rst_n) begin
      records_counted : assert (open_q == queued);
      unread_counted :
      assert (unread_q == OPEN_W'(dut.desc_queue.queue_count) + OPEN_W'(dut.lookup_valid_q));
      measure_length_checked :
      assert (!dut.measure_valid_q || dut.measure_length_ok_q == length_in_range(
          dut.measure_length_q
      ));
      check_length_checked :
      assert (!dut.check_valid_q || dut.check_length_ok_q == length_in_range(dut.check_length_q));
      tracked_located : assert (!tracked_q || located && located_tag == tracked_tag_q);
      tracked_length_located : assert (!tracked_q || located_length == tracked_length_q);
      tracked_refusal_located : assert (!tracked_q || length_ok || located_refused);
      stamped_located :
      assert (!stamped_q || tracked_q && located_has_stamp && located_stamp == tracked_stamp_q
            && unread_ahead_q == ahead_q - measured);
      lookup_done_located : assert (!tracked_q || stamped_q || ahead_q < measured);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      tracked_inside : assert (!tracked_q || ahead_q < open_q);
      tracked_popped_in_order : assert (!tracked_pop || record.tag == tracked_tag_q);
      bad_length_refused : assert (!tracked_pop || length_ok || record.error);
      length_kept : assert (!tracked_pop || record.error || record.length == tracked_length_q);
      unread_inside : assert (!stamped_q || unread_ahead_q < unread_q);
      stamp_holds_bank : assert (!stamped_q || bank.in_use[tracked_stamp_q]);
      lookup_of_stamp : assert (!tracked_lookup || dut.lookup_q.stamp == tracked_stamp_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      descriptor_queue_no_overflow : assert (!accept || !dut.desc_queue.unused_queue_full);
      record_queue_no_overflow : assert (!dut.check_valid_q || !dut.unused_record_full);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_stamp
    always_comb begin
      if (running_q) begin
        stamp_of_active_bank : assert (!bank.in_use[b] || in_use_q[b] || active_q == BANK_W'(b));
      end
    end
  end

endmodule
