// Formal harness of hv_record_queue: departure order, entry reuse and room, with the stage's frame
// timing as the environment
module hv_record_queue_formal
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          advance_in,
    // A frame's first slot enters when no frame is open
    input logic          start,
    // The open frame's last slot enters, from slot index MIN_FRAME - 1 on
    input logic          stop,
    input frame_record_t push_record,
    // Marks of any frame numbers
    input marks_t        marks,
    // Marks the pushed record to track
    input logic          track
);

  // Advances from a first slot entering to its departure, and from a last slot entering to the
  // frame's last write-back, as in hv_stage
  localparam int unsigned DEPART_DELAY = STAGE_LATENCY - 1;
  localparam int unsigned FINISH_DELAY = STEP_WRITE;
  localparam int unsigned TIMER_W = $clog2(DEPART_DELAY + 1);
  // First slots are at least MIN_FRAME advances apart, so at most this many wait to depart
  localparam int unsigned PENDING = DEPART_DELAY / MIN_FRAME + 1;
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);
  localparam int unsigned INDEX_W = $clog2(MIN_FRAME);
  localparam int unsigned OPEN_W = 3;

  logic advance;
  logic push;
  logic depart;
  logic finish;
  frame_record_t [RECORD_QUEUE-1:0] records;
  record_index_t newest;
  record_index_t departing;
  logic push_skip;
  logic newest_skip;
  frame_record_t departing_record;

  assign advance = advance_in && rst_n;

  hv_record_queue dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance         (advance),
      .push            (push),
      .push_record     (push_record),
      .depart          (depart),
      .finish          (finish),
      .marks           (marks),
      .records         (records),
      .newest          (newest),
      .push_skip       (push_skip),
      .newest_skip     (newest_skip),
      .departing_record(departing_record)
  );

  assign departing = dut.departing;

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Open frame and the index of its next slot, saturated at MIN_FRAME - 1
  logic open_q;
  logic [INDEX_W-1:0] index_q;
  logic last;

  assign push = advance && start && !open_q;
  assign last = advance && stop && open_q && index_q == INDEX_W'(MIN_FRAME - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      index_q <= '0;
    end else if (push) begin
      open_q  <= 1'b1;
      index_q <= INDEX_W'(1);
    end else if (last) begin
      open_q <= 1'b0;
    end else if (advance && open_q && index_q != INDEX_W'(MIN_FRAME - 1)) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Departures, oldest first
  logic [PENDING-1:0] waiting_q;
  logic [PENDING-1:0][TIMER_W-1:0] depart_timer_q;

  assign depart = advance && waiting_q[0] && depart_timer_q[0] == TIMER_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      depart_timer_q <= '0;
    end else if (advance) begin
      logic [PENDING-1:0] waiting;
      logic [PENDING-1:0][TIMER_W-1:0] timer;
      waiting = waiting_q;
      timer   = depart_timer_q;
      for (int p = 0; p < PENDING; p++) begin
        if (waiting[p]) timer[p] = timer[p] - 1'b1;
      end
      if (depart) begin
        waiting = waiting >> 1;
        timer   = timer >> TIMER_W;
      end
      if (push) begin
        for (int p = PENDING - 1; p >= 0; p--) begin
          if (p == 0 || waiting[p-1]) begin
            if (!waiting[p]) begin
              waiting[p] = 1'b1;
              timer[p]   = TIMER_W'(DEPART_DELAY);
            end
          end
        end
      end
      waiting_q <= waiting;
      depart_timer_q <= timer;
    end
  end

  // Last write-back. Last slots are at least MIN_FRAME advances apart, so one timer is enough.
  logic finish_waiting_q;
  logic [TIMER_W-1:0] finish_timer_q;

  assign finish = advance && finish_waiting_q && finish_timer_q == TIMER_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_waiting_q <= 1'b0;
      finish_timer_q   <= '0;
    end else if (advance) begin
      if (last) begin
        finish_waiting_q <= 1'b1;
        finish_timer_q   <= TIMER_W'(FINISH_DELAY);
      end else if (finish) begin
        finish_waiting_q <= 1'b0;
      end else if (finish_waiting_q) begin
        finish_timer_q <= finish_timer_q - 1'b1;
      end
    end
  end

  // Records pushed and not yet departed, and frames started and not yet finished
  logic [OPEN_W-1:0] undeparted_q;
  logic [OPEN_W-1:0] unfinished_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undeparted_q <= '0;
      unfinished_q <= '0;
    end else begin
      undeparted_q <= undeparted_q + OPEN_W'(push) - OPEN_W'(depart);
      unfinished_q <= unfinished_q + OPEN_W'(push) - OPEN_W'(finish);
    end
  end

  // Tracked record, its entry, and the departures and finishes ahead of it
  logic tracked_q;
  logic tracked_departed_q;
  logic tracked_finished_q;
  frame_record_t tracked_record_q;
  record_index_t tracked_entry_q;
  logic [OPEN_W-1:0] departs_ahead_q;
  logic [OPEN_W-1:0] finishes_ahead_q;
  logic tracked_depart;
  logic tracked_finish;
  logic tracked_live;

  assign tracked_depart = tracked_q && !tracked_departed_q && depart && departs_ahead_q == '0;
  assign tracked_finish = tracked_q && !tracked_finished_q && finish && finishes_ahead_q == '0;
  assign tracked_live   = tracked_q && !(tracked_departed_q && tracked_finished_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      tracked_departed_q <= 1'b0;
      tracked_finished_q <= 1'b0;
      departs_ahead_q <= '0;
      finishes_ahead_q <= '0;
    end else if (!tracked_live && push && track) begin
      tracked_q <= 1'b1;
      tracked_departed_q <= 1'b0;
      tracked_finished_q <= 1'b0;
      tracked_record_q <= push_record;
      tracked_entry_q <= dut.next_free;
      departs_ahead_q <= undeparted_q - OPEN_W'(depart);
      finishes_ahead_q <= unfinished_q - OPEN_W'(finish);
    end else begin
      if (tracked_depart) tracked_departed_q <= 1'b1;
      else if (depart && !tracked_departed_q) departs_ahead_q <= departs_ahead_q - 1'b1;
      if (tracked_finish) tracked_finished_q <= 1'b1;
      else if (finish && !tracked_finished_q) finishes_ahead_q <= finishes_ahead_q - 1'b1;
    end
  end

  // Records pushed and not yet freed
  localparam int unsigned STORED_W = $clog2(RECORD_QUEUE + 1);

  logic [STORED_W-1:0] stored_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stored_q <= '0;
    else stored_q <= stored_q + STORED_W'(push) - STORED_W'(dut.free);
  end

  // Invariants of the timers and of the queue's flags and pointers, which make the proof inductive
  logic [PENDING_W-1:0] waiting_count;
  logic [  TIMER_W-1:0] newest_timer;

  always_comb begin
    waiting_count = '0;
    newest_timer  = '0;
    for (int p = 0; p < PENDING; p++) begin
      if (waiting_q[p]) begin
        waiting_count = waiting_count + 1'b1;
        newest_timer  = depart_timer_q[p];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      waiting_counted : assert (32'(undeparted_q) == 32'(waiting_count));
      unfinished_counted : assert (unfinished_q == OPEN_W'(open_q) + OPEN_W'(finish_waiting_q));
      stored_in_range : assert (32'(stored_q) <= RECORD_QUEUE);
      stored_covers_open :
      assert (32'(undeparted_q) <= 32'(stored_q) && 32'(unfinished_q) <= 32'(stored_q));
      done_freed_next :
      assert (32'(stored_q) <= 32'(undeparted_q) + 1 || 32'(stored_q) <= 32'(unfinished_q) + 1);
      oldest_counted : assert (dut.next_free - dut.oldest == record_index_t'(stored_q));
      departing_counted : assert (dut.next_free - dut.departing == record_index_t'(undeparted_q));
      finishing_counted : assert (dut.next_free - dut.finishing == record_index_t'(unfinished_q));
      finish_timer_in_range :
      assert (!finish_waiting_q || finish_timer_q >= TIMER_W'(1)
          && finish_timer_q <= TIMER_W'(FINISH_DELAY));
      finish_before_next_last :
      assert (!open_q || !finish_waiting_q || 32'(index_q) + 32'(finish_timer_q) <= FINISH_DELAY);
      open_timer :
      assert (!open_q || (index_q == INDEX_W'(MIN_FRAME - 1)
          ? waiting_count == '0 || 32'(newest_timer) + MIN_FRAME - 1 <= DEPART_DELAY + 1
          : waiting_count != '0 && 32'(newest_timer) + 32'(index_q) == DEPART_DELAY + 1));
      closed_timer :
      assert (open_q || waiting_count == '0 || 32'(newest_timer) + MIN_FRAME <= DEPART_DELAY + 1);
    end
  end

  for (genvar p = 0; p < PENDING; p++) begin : g_waiting
    always_comb begin
      if (rst_n) begin
        waiting_packed : assert (p == 0 || waiting_q[p] <= waiting_q[p-1]);
        timer_in_range :
        assert (!waiting_q[p] || depart_timer_q[p] >= TIMER_W'(1)
            && depart_timer_q[p] <= TIMER_W'(DEPART_DELAY));
        if (p > 0) begin
          timers_spaced :
          assert (!waiting_q[p] || 32'(depart_timer_q[p]) >= 32'(depart_timer_q[p-1]) + MIN_FRAME);
        end
      end
    end
  end

  for (genvar e = 0; e < RECORD_QUEUE; e++) begin : g_entry
    record_index_t age;

    // Records pushed after this entry's, if it is held
    assign age = dut.next_free - record_index_t'(e) - 1'b1;

    always_comb begin
      if (rst_n) begin
        held_counted : assert (dut.held[e] == (32'(age) < 32'(stored_q)));
        departed_counted :
        assert (!dut.held[e] || dut.departed[e] == (32'(age) >= 32'(undeparted_q)));
        finished_counted :
        assert (!dut.held[e] || dut.finished[e] == (32'(age) >= 32'(unfinished_q)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      tracked_departure_counted :
      assert (!tracked_live || tracked_departed_q || departs_ahead_q < undeparted_q
          && dut.departing + record_index_t'(departs_ahead_q) == tracked_entry_q);
      tracked_finish_counted :
      assert (!tracked_live || tracked_finished_q || finishes_ahead_q < unfinished_q
          && dut.finishing + record_index_t'(finishes_ahead_q) == tracked_entry_q);
      tracked_held : assert (!tracked_live || dut.held[tracked_entry_q]);
      tracked_departed_flag :
      assert (!tracked_live || dut.departed[tracked_entry_q] == tracked_departed_q);
      tracked_finished_flag :
      assert (!tracked_live || dut.finished[tracked_entry_q] == tracked_finished_q);
    end
  end

  // A record is told by its tag, length and degree, which keeps the stored words small
  function automatic logic same_record(frame_record_t stored, frame_record_t pushed);
    return stored.tag == pushed.tag && stored.length == pushed.length
        && stored.profile.ksel == pushed.profile.ksel;
  endfunction

  // Skip decision of the newest push
  logic pushed_skip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_skip_q <= 1'b0;
    end else if (push) begin
      pushed_skip_q <= push_skip;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      skip_needs_gate : assert (!push_skip || push_record.profile.gate);
      newest_skip_kept : assert (newest_skip == pushed_skip_q);
      departing_keeps_mark : assert (!records[departing].marked || departing_record.marked);
      departing_same_record : assert (same_record(departing_record, records[departing]));
      departs_in_order :
      assert (!tracked_depart || departing == tracked_entry_q && same_record(
          records[departing], tracked_record_q
      ));
      finish_marks_own_entry : assert (!tracked_finish || dut.finishing == tracked_entry_q);
      not_reused_while_live : assert (!(push && tracked_live && dut.next_free == tracked_entry_q));
      record_kept_while_live :
      assert (!tracked_live || same_record(records[tracked_entry_q], tracked_record_q));
      no_overflow :
      assert (!push || !dut.held[dut.next_free] || dut.free && dut.oldest == dut.next_free);
      departures_in_range : assert (!push || !waiting_q[PENDING-1] || depart);
    end
  end

endmodule
