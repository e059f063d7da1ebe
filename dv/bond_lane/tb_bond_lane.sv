// Unit test of the bonded block's two LLR lanes, join and status merge, against a reference of the
// framing rules and a behavioural model of the two instances
module tb_bond_lane;
  import hv_pkg::*;
  import hv_bond_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 8000;
  localparam int unsigned SKEW_PAIRS = 12;
  localparam int unsigned RATE_PAIRS = 6;
  localparam int unsigned SHORT_PAIR = 32;
  localparam int unsigned FLAG_FILL_PAIRS = FLAG_FIFO_DEPTH + 6;
  localparam int unsigned STALL_CYCLES = 60;
  localparam int unsigned RANDOM_PAIRS = 160;
  localparam int unsigned LONG_PACKET = 40;
  localparam int unsigned OWED_HOLD = 200;
  localparam int unsigned OWED_RELEASE = 100;

  typedef struct {
    logic [LLR_SLOT_W-1:0] data;
    bit last;
  } slot_t;

  typedef enum {
    FRAMING_EXACT,
    FRAMING_EARLY,
    FRAMING_MISSING
  } framing_e;

  // One pair as the instances finish it
  typedef struct {
    int unsigned length;
    bit error;
    int unsigned beats;
    logic [LANES-1:0][DEC_USER_W-1:0] status;
    lane_flags_t [LANES-1:0] flags;
  } pair_t;

  typedef struct {
    int unsigned pair;
    int unsigned ready;
  } frame_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Units under test, wired as in hv_fec_bond
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) llr[LANES] ();
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) framed[LANES] ();
  hv_bond_length_if lengths[LANES] ();
  hv_bond_flag_if lane_flags[LANES] ();
  hv_bond_event_if events ();

  logic desc_valid;
  logic [FRAME_LEN_W-1:0] desc_length;
  logic length_push;
  logic [LANES-1:0] llr_tvalid;
  logic [LANES-1:0] llr_tready;
  logic [LANES-1:0][LLR_SLOT_W-1:0] llr_tdata;
  logic [LANES-1:0] llr_tlast;
  logic fault;
  logic instance_tvalid;
  logic [LANES-1:0][LLR_SLOT_W-1:0] instance_tdata;
  logic instance_tlast;
  logic [LANES-1:0] instance_tready;
  logic dec_out_tvalid;
  logic dec_out_tready;
  logic dec_out_tlast;
  logic [LANES-1:0][DEC_USER_W-1:0] lane_tuser;
  logic [BOND_DEC_USER_W-1:0] dec_out_tuser;
  logic [LANES-1:0] flag_room;
  logic [LANES-1:0] framer_emit;
  logic [LANES-1:0] framed_valid;

  // The fork of dec_desc: both length FIFOs take the pair's N in one cycle
  assign length_push = rst_n && desc_valid && lengths[0].room && lengths[1].room;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign llr[lane].tvalid = llr_tvalid[lane];
    assign llr_tready[lane] = llr[lane].tready;
    assign llr[lane].tdata = llr_tdata[lane];
    assign llr[lane].tlast = llr_tlast[lane];
    assign llr[lane].tuser = '0;
    assign lengths[lane].push = length_push;
    assign lengths[lane].length = desc_length;
    assign flag_room[lane] = lane_flags[lane].room;
    assign framed_valid[lane] = framed[lane].tvalid;

    hv_bond_llr_lane dut_lane (
        .clk   (clk),
        .rst_n (rst_n),
        .llr   (llr[lane]),
        .length(lengths[lane]),
        .framed(framed[lane]),
        .flags (lane_flags[lane])
    );

    assign framer_emit[lane] = dut_lane.framer.emit;
  end

  hv_bond_join dut_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane0     (framed[0]),
      .lane1     (framed[1]),
      .fault     (fault),
      .llr_tvalid(instance_tvalid),
      .llr0_tdata(instance_tdata[0]),
      .llr1_tdata(instance_tdata[1]),
      .llr_tlast (instance_tlast),
      .llr_tready(instance_tready)
  );

  hv_bond_status dut_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane0_flags   (lane_flags[0]),
      .lane1_flags   (lane_flags[1]),
      .dec_out_tvalid(dec_out_tvalid),
      .dec_out_tready(dec_out_tready),
      .dec_out_tlast (dec_out_tlast),
      .lane_tuser    (lane_tuser),
      .dec_out_tuser (dec_out_tuser),
      .events        (events)
  );

  // Traffic and expectations
  slot_t to_send[LANES][$];
  slot_t stream[LANES][$];
  slot_t expected[LANES][$];
  int unsigned to_describe[$];
  pair_t pairs[$];
  frame_t frames[$];

  // Test settings
  int unsigned cycle;
  int unsigned lane_start[LANES];
  int unsigned lane_gap_percent[LANES];
  int unsigned lane_stall_per_mille[LANES];
  int unsigned lane_pause_after[LANES];
  int unsigned lane_resume[LANES];
  int unsigned desc_gap_percent;
  int unsigned ready_percent;
  int unsigned out_ready_percent;
  bit hold_out;
  bit lone_ready;
  bit split_ready;
  int unsigned frame_delay_max;
  int unsigned error_delay_max;
  bit errors_ahead;
  int unsigned error_release;
  bit errors_late;

  // Progress and observations
  int unsigned errors;
  int unsigned described;
  int unsigned accepted[LANES];
  int unsigned passed;
  int unsigned passed_lasts;
  int unsigned started;
  int unsigned written_flags;
  int unsigned frames_done;
  int unsigned error_frames;
  int unsigned owed_frames;
  int unsigned error_flags_dropped;
  int unsigned stall_left[LANES];
  int unsigned last_progress;
  int unsigned first_accept;
  int unsigned first_offer;
  int unsigned first_pass;
  int unsigned last_pass;
  bit tready_seen_low[LANES];
  bit skew_check;
  int unsigned beat;
  int unsigned flag_full_seen;
  int unsigned owed_now[LANES];
  int unsigned owed_most[LANES];
  bit owed_two_before[LANES];
  bit owed_behind_before[LANES];
  int unsigned owed_two_hits[LANES];
  int unsigned owed_behind_hits[LANES];

  // The testbench's tasks and functions are static methods of a class, because Verilator compiles
  // each of them once there, while it copies a module's task into every call. The checks of each
  // cycle stay in the module, where Verilator orders their reads against the units' registers.
  class lane_test;
    static task automatic fail(string message);
      errors++;
      $error("cycle %0d: %s", cycle, message);
    endtask

    static function automatic logic [LLR_SLOT_W-1:0] random_slot();
      logic [LLR_SLOT_W-1:0] value;
      for (int word = 0; word < (LLR_SLOT_W + 31) / 32; word++) begin
        value = LLR_SLOT_W'({value, 32'($urandom())});
      end
      // Never zero, so that a pad is told from a lane slot
      value[0] = 1'b1;
      return value;
    endfunction

    static function automatic bit in_range(int unsigned length);
      return length >= MIN_FRAME && length <= MAX_FRAME;
    endfunction

    // Reference of one lane's framing, from the lane's slots as they were sent
    static function automatic lane_flags_t frame_lane(int lane, int unsigned length);
      lane_flags_t flags;
      slot_t slot;
      slot_t zero;
      bit ended;

      flags = '0;
      zero.data = '0;
      if (!in_range(length)) begin
        zero.last = 1'b1;
        expected[lane].push_back(zero);
        do begin
          slot = stream[lane].pop_front();
        end while (!slot.last);
        return flags;
      end

      ended = 1'b0;
      for (int unsigned index = 0; index < length; index++) begin
        if (ended) begin
          zero.last = index == length - 1;
          expected[lane].push_back(zero);
          continue;
        end
        slot = stream[lane].pop_front();
        expected[lane].push_back('{data: slot.data, last: index == length - 1});
        if (slot.last && index < length - 1) begin
          ended = 1'b1;
          flags.early = 1'b1;
        end else if (!slot.last && index == length - 1) begin
          flags.missing = 1'b1;
          do begin
            slot = stream[lane].pop_front();
          end while (!slot.last);
        end
      end
      return flags;
    endfunction

    // Slots one lane sends for one pair
    static task automatic send_packet(int lane, int unsigned count, int unsigned last_at);
      slot_t slot;
      for (int unsigned index = 0; index < count; index++) begin
        slot.data = random_slot();
        slot.last = index == last_at;
        to_send[lane].push_back(slot);
        stream[lane].push_back(slot);
      end
    endtask

    static task automatic send_lane(int lane, int unsigned length, framing_e framing,
                                    int unsigned extra);
      if (!in_range(length)) begin
        send_packet(lane, extra, extra - 1);
      end else if (framing == FRAMING_EXACT) begin
        send_packet(lane, length, length - 1);
      end else if (framing == FRAMING_EARLY) begin
        send_packet(lane, extra + 1, extra);
      end else begin
        send_packet(lane, length + extra, length + extra - 1);
      end
    endtask

    // A pair with the given framing on each lane; extra is the early tlast's slot, the slots after
    // a missing tlast, or the packet of an N out of range
    static task automatic add_pair(int unsigned length, framing_e framing0, framing_e framing1,
                                   int unsigned extra0, int unsigned extra1, bit invalid);
      pair_t pair;

      send_lane(0, length, framing0, extra0);
      send_lane(1, length, framing1, extra1);
      pair.length = length;
      pair.error  = invalid || !in_range(length);
      pair.beats  = pair.error ? 1 : $urandom_range(3, 1);
      for (int lane = 0; lane < LANES; lane++) begin
        pair.flags[lane] = frame_lane(lane, length);
        pair.status[lane] = {$urandom(), 16'($urandom())};
        pair.status[lane][STATUS_DESC_INVALID_BIT] = pair.error;
        pair.status[lane][STATUS_TLAST_EARLY_BIT] = 1'b0;
        pair.status[lane][STATUS_TLAST_MISSING_BIT] = 1'b0;
      end
      pairs.push_back(pair);
      to_describe.push_back(length);
    endtask

    static function automatic framing_e random_framing();
      int unsigned draw = $urandom_range(99, 0);
      if (draw < 50) return FRAMING_EXACT;
      if (draw < 75) return FRAMING_EARLY;
      return FRAMING_MISSING;
    endfunction

    static function automatic int unsigned random_extra(int unsigned length, framing_e framing);
      if (!in_range(length)) return $urandom_range(LONG_PACKET, 1);
      if (framing == FRAMING_EARLY) return $urandom_range(length - 2, 0);
      if (framing == FRAMING_MISSING)
        return $urandom_range(1, 0) == 0 ? 1 : $urandom_range(LONG_PACKET, 2);
      return 0;
    endfunction

    static function automatic int unsigned random_length();
      int unsigned draw = $urandom_range(99, 0);
      if (draw < 4) return $urandom_range(MIN_FRAME - 1, 0);
      if (draw < 8) return $urandom_range(2 ** FRAME_LEN_W - 1, MAX_FRAME + 1);
      if (draw < 10) return MIN_FRAME;
      if (draw < 80) return $urandom_range(64, MIN_FRAME);
      return $urandom_range(300, 65);
    endfunction

    static task automatic add_random_pair();
      int unsigned length;
      framing_e framing[LANES];
      int unsigned extra[LANES];

      length = random_length();
      for (int lane = 0; lane < LANES; lane++) begin
        framing[lane] = random_framing();
        extra[lane]   = random_extra(length, framing[lane]);
      end
      add_pair(length, framing[0], framing[1], extra[0], extra[1], $urandom_range(9, 0) == 0);
    endtask

    // Everything in flight is dropped with the units' reset
    static task automatic clear_traffic();
      for (int lane = 0; lane < LANES; lane++) begin
        to_send[lane].delete();
        stream[lane].delete();
        expected[lane].delete();
        accepted[lane] = 0;
        tready_seen_low[lane] = 1'b0;
        stall_left[lane] = 0;
        lane_start[lane] = 0;
        lane_gap_percent[lane] = 0;
        lane_stall_per_mille[lane] = 0;
        lane_pause_after[lane] = '1;
        lane_resume[lane] = 0;
      end
      to_describe.delete();
      pairs.delete();
      frames.delete();
      described = 0;
      passed = 0;
      passed_lasts = 0;
      started = 0;
      frames_done = 0;
      beat = 0;
      first_accept = 0;
      first_offer = 0;
      first_pass = 0;
      last_pass = 0;
      desc_gap_percent = 0;
      ready_percent = 100;
      out_ready_percent = 100;
      hold_out = 1'b0;
      lone_ready = 1'b0;
      split_ready = 1'b0;
      skew_check = 1'b0;
      frame_delay_max = 20;
      error_delay_max = 4;
      errors_ahead = 1'b0;
      error_release = 0;
      errors_late = 1'b0;
      owed_most = '{default: 0};
    endtask

    static task automatic reset_units(int unsigned reset_cycles);
      rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
      clear_traffic();
      fault <= 1'b0;
      rst_n <= 1'b1;
      @(posedge clk);
    endtask

    static task automatic wait_done(string phase);
      while (!traffic_done()) @(posedge clk);
      repeat (4) @(posedge clk);
      if (instance_tvalid || dec_out_tvalid)
        fail($sformatf("%s: traffic left after the end", phase));
      $display("%s: %0d pairs, %0d slot pairs passed", phase, pairs.size(), passed);
    endtask

    // Phases
    static task automatic latency_phase();
      reset_units(3);
      add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EXACT, 0, 0, 1'b0);
      lane_start[0] = cycle + 10;
      lane_start[1] = cycle + 10;
      wait_done("latency");
      if (first_offer != first_accept + SHELL_LLR_LATENCY) begin
        fail($sformatf(
             "slot accepted in cycle %0d offered in cycle %0d, not %0d cycles later",
             first_accept,
             first_offer,
             SHELL_LLR_LATENCY
             ));
      end
    endtask

    static task automatic rate_phase();
      reset_units(2);
      for (int unsigned pair = 0; pair < RATE_PAIRS; pair++) begin
        add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EXACT, 0, 0, 1'b0);
      end
      lane_start[0] = cycle + 30;
      lane_start[1] = cycle + 30;
      wait_done("full rate");
      if (last_pass - first_pass + 1 != RATE_PAIRS * SHORT_PAIR) begin
        fail($sformatf(
             "%0d slot pairs took %0d cycles", RATE_PAIRS * SHORT_PAIR, last_pass - first_pass + 1
             ));
      end
    endtask

    static task automatic skew_phase(int lead, int unsigned skew);
      reset_units(2);
      for (int unsigned pair = 0; pair < SKEW_PAIRS; pair++) begin
        add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EXACT, 0, 0, 1'b0);
      end
      lane_start[lead] = cycle + 20;
      lane_start[1-lead] = cycle + 20 + skew;
      skew_check = 1'b1;
      wait_done($sformatf("lane %0d ahead by %0d", lead, skew));
      if (tready_seen_low[lead] != (skew > DESKEW_SLACK)) begin
        fail($sformatf(
             "lane %0d ahead by %0d %s tready low",
             lead,
             skew,
             tready_seen_low[lead] ? "saw" : "never saw"
             ));
      end
      if (tready_seen_low[1-lead]) fail($sformatf("lane %0d behind saw tready low", 1 - lead));
    endtask

    // Short pairs with dec_out held, until both framers wait before a pair with a full flag FIFO
    static task automatic flag_fill_phase();
      int unsigned waiting;

      reset_units(2);
      for (int unsigned pair = 0; pair < FLAG_FILL_PAIRS; pair++) begin
        framing_e framing[LANES];
        int unsigned extra[LANES];

        for (int lane = 0; lane < LANES; lane++) begin
          framing[lane] = random_framing();
          extra[lane]   = random_extra(SHORT_PAIR, framing[lane]);
        end
        // The pair that waits to start ends on a lane slot on lane 0 and on a pad on lane 1
        if (pair == FLAG_FIFO_DEPTH) begin
          framing[0] = FRAMING_EXACT;
          framing[1] = FRAMING_EARLY;
          extra[1]   = 3;
        end
        add_pair(SHORT_PAIR, framing[0], framing[1], extra[0], extra[1], 1'b0);
      end

      hold_out = 1'b1;
      while (passed == 0 || cycle - last_pass < STALL_CYCLES) @(posedge clk);
      waiting = FLAG_FIFO_DEPTH * SHORT_PAIR;
      if (passed_lasts != FLAG_FIFO_DEPTH || passed != waiting) begin
        fail($sformatf(
             "framers stopped after %0d slot pairs and %0d pairs, not %0d and %0d",
             passed,
             passed_lasts,
             waiting,
             FLAG_FIFO_DEPTH
             ));
      end
      if (flag_room != '0) fail("flag FIFOs not full while held");
      if (framed_valid != '0) fail("a framer started the pair that waits for room");
      hold_out = 1'b0;
      out_ready_percent = 70;
      wait_done("flag FIFOs full");
    endtask

    // After a fault the join follows lane 0's instance alone
    static task automatic fault_phase();
      reset_units(2);
      fault <= 1'b1;
      lone_ready = 1'b1;
      for (int unsigned pair = 0; pair < 3; pair++) begin
        add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EARLY, 0, 5, 1'b0);
      end
      wait_done("after a fault");
    endtask

    // Instances that disagree on tready get no slot pair, as long as no fault is flagged
    static task automatic split_ready_phase();
      reset_units(2);
      split_ready = 1'b1;
      for (int unsigned pair = 0; pair < 4; pair++) begin
        add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_MISSING, 0, 2, 1'b0);
      end
      wait_done("instances ready apart");
    endtask

    // N at and past both limits
    static task automatic limits_phase();
      reset_units(2);
      add_pair(MIN_FRAME, FRAMING_EARLY, FRAMING_MISSING, MIN_FRAME - 2, 1, 1'b0);
      add_pair(MIN_FRAME - 1, FRAMING_EXACT, FRAMING_EXACT, MIN_FRAME - 1, 1, 1'b0);
      add_pair(MAX_FRAME + 1, FRAMING_EXACT, FRAMING_EXACT, 3, MAX_FRAME + 1, 1'b0);
      add_pair(0, FRAMING_EXACT, FRAMING_EXACT, 1, 2, 1'b0);
      add_pair(2 ** FRAME_LEN_W - 1, FRAMING_EXACT, FRAMING_EXACT, 2, 1, 1'b0);
      add_pair(MAX_FRAME, FRAMING_EARLY, FRAMING_EXACT, 100, 0, 1'b0);
      add_pair(MIN_FRAME, FRAMING_MISSING, FRAMING_EARLY, 3, 0, 1'b0);
      wait_done("length limits");
    endtask

    // Random pairs, skew, gaps and readiness, with a reset in mid-traffic
    static task automatic random_phase(int unsigned count, bit reset_midway);
      reset_units($urandom_range(3, 1));
      for (int unsigned pair = 0; pair < count; pair++) add_random_pair();
      for (int lane = 0; lane < LANES; lane++) begin
        lane_start[lane] = cycle + $urandom_range(80, 0);
        lane_gap_percent[lane] = $urandom_range(50, 0);
        lane_stall_per_mille[lane] = $urandom_range(4, 0);
      end
      desc_gap_percent = $urandom_range(60, 0);
      ready_percent = $urandom_range(100, 50);
      out_ready_percent = $urandom_range(100, 30);
      frame_delay_max = $urandom_range(60, 1);
      error_delay_max = $urandom_range(8, 0);
      if (reset_midway) begin
        while (passed_lasts < count / 2) @(posedge clk);
        repeat ($urandom_range(20, 0)) @(posedge clk);
        $display("reset with %0d pairs in flight", pairs.size() - frames_done);
        return;
      end
      wait_done("random");
    endtask

    // Three error frames leave while one lane has sent nothing, so the status merge owes that lane
    // three pairs, then pairs with framing errors on both lanes whose flags must be exact. The
    // instances start a pair only once the previous pair's last slot has passed, so in the block a
    // lane owes at most one pair, and only this instance model lets error frames run ahead.
    static task automatic owed_phase(int lagging);
      int leading = 1 - lagging;

      reset_units(2);
      errors_ahead = 1'b1;
      error_delay_max = 0;
      if (lagging == 0) begin
        add_pair(SHORT_PAIR, FRAMING_EARLY, FRAMING_EXACT, 4, 0, 1'b1);
        add_pair(0, FRAMING_EXACT, FRAMING_EXACT, 3, 1, 1'b0);
        add_pair(SHORT_PAIR + 8, FRAMING_MISSING, FRAMING_EXACT, 2, 0, 1'b1);
      end else begin
        add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EARLY, 0, 4, 1'b1);
        add_pair(0, FRAMING_EXACT, FRAMING_EXACT, 1, 3, 1'b0);
        add_pair(SHORT_PAIR + 8, FRAMING_EXACT, FRAMING_MISSING, 0, 2, 1'b1);
      end
      add_flagged_pairs();
      lane_start[leading] = cycle + 5;
      lane_start[lagging] = cycle + OWED_HOLD;
      wait_done($sformatf("lane %0d behind three error frames", lagging));
      $display("pairs owed at most: %0d on lane 0, %0d on lane 1", owed_most[0], owed_most[1]);
      if (owed_most[lagging] < 2) fail($sformatf("lane %0d behind never owed two pairs", lagging));
      check_none_owed();
    endtask

    // The same three error frames, but both lanes send at once and the lane behind stops one slot
    // short of the first pair's end, until long after the error frames have left. The lane ahead
    // has then pushed the first pair's flags, and the lane behind owes all three pairs. The join
    // passes a slot pair only when both framers hold one, so a framer runs at most one slot ahead
    // and the lane ahead still owes the other two. No lane can owe two pairs while the other owes
    // none.
    static task automatic owed_apart_phase(int lagging);
      int leading = 1 - lagging;
      framing_e framing[LANES] = '{default: FRAMING_EXACT};
      int unsigned extra[LANES] = '{default: 0};

      reset_units(2);
      errors_ahead = 1'b1;
      error_delay_max = 0;
      error_release = cycle + OWED_RELEASE;
      framing[lagging] = FRAMING_MISSING;
      extra[lagging] = 2;
      add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EXACT, 0, 0, 1'b1);
      add_pair(0, FRAMING_EXACT, FRAMING_EXACT, 2, 3, 1'b0);
      add_pair(SHORT_PAIR + 8, framing[0], framing[1], extra[0], extra[1], 1'b1);
      add_flagged_pairs();
      lane_start[leading] = cycle + 5;
      lane_start[lagging] = cycle + 5;
      lane_pause_after[lagging] = SHORT_PAIR - 1;
      lane_resume[lagging] = cycle + OWED_HOLD;
      wait_done($sformatf(
                "lane %0d one slot short of three error pairs, lane %0d sending", lagging, leading
                ));
      $display("pairs owed at most: %0d on lane 0, %0d on lane 1", owed_most[0], owed_most[1]);
      if (owed_most[lagging] < 2 || owed_most[leading] >= owed_most[lagging]) begin
        fail($sformatf(
             "lane %0d behind owed at most %0d pairs, lane %0d ahead %0d",
             lagging,
             owed_most[lagging],
             leading,
             owed_most[leading]
             ));
      end
      check_none_owed();
    endtask

    // Pairs with framing errors on both lanes after the error frames
    static task automatic add_flagged_pairs();
      add_pair(SHORT_PAIR, FRAMING_EARLY, FRAMING_MISSING, 9, 1, 1'b0);
      add_pair(SHORT_PAIR, FRAMING_MISSING, FRAMING_EARLY, 3, 0, 1'b0);
      add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EXACT, 0, 0, 1'b0);
      add_pair(MIN_FRAME, FRAMING_EARLY, FRAMING_EARLY, 5, MIN_FRAME - 2, 1'b0);
    endtask

    static task automatic check_none_owed();
      if (dut_status.g_lane[0].owed_count_q != '0 || dut_status.g_lane[1].owed_count_q != '0) begin
        fail("pairs still owed after the last pair");
      end
    endtask

    // Error frames that leave long after both lanes have pushed their pairs' flags, so the status
    // merge drops lane 0's early and missing flags
    static task automatic late_error_phase();
      int unsigned dropped_before = error_flags_dropped;
      int unsigned dropped;

      reset_units(2);
      errors_late = 1'b1;
      add_pair(SHORT_PAIR, FRAMING_EARLY, FRAMING_MISSING, 5, 2, 1'b1);
      add_pair(SHORT_PAIR, FRAMING_MISSING, FRAMING_EXACT, 1, 0, 1'b1);
      add_pair(SHORT_PAIR, FRAMING_EXACT, FRAMING_EARLY, 0, 7, 1'b0);
      wait_done("error frames after their flags");
      dropped = error_flags_dropped - dropped_before;
      if (dropped != 2) fail($sformatf("%0d error frames dropped flags, not 2", dropped));
    endtask
  endclass

  function automatic bit traffic_done();
    return to_send[0].size() == 0 && to_send[1].size() == 0 && expected[0].size() == 0
        && expected[1].size() == 0 && to_describe.size() == 0 && frames_done == pairs.size();
  endfunction

  // The instances: take slot pairs, start each pair after the previous one's last slot, and put
  // out its frame a few cycles after its last slot, or after its start for an error frame
  function automatic void schedule_frame(int unsigned pair, int unsigned delay);
    frame_t frame;
    frame.pair  = pair;
    frame.ready = cycle + delay;
    if (frames.size() > 0 && frames[$].ready > frame.ready) frame.ready = frames[$].ready;
    frames.push_back(frame);
  endfunction

  task automatic take_pair();
    slot_t want;
    for (int lane = 0; lane < LANES; lane++) begin
      if (expected[lane].size() == 0) begin
        lane_test::fail($sformatf("lane %0d slot passed with none expected", lane));
        continue;
      end
      want = expected[lane].pop_front();
      if (instance_tdata[lane] !== want.data) begin
        lane_test::fail($sformatf(
                        "lane %0d slot %0d of pair %0d differs%s",
                        lane,
                        passed,
                        passed_lasts,
                        want.data == '0 ? " (a pad was expected)" : ""
                        ));
      end
      if (instance_tlast !== want.last) begin
        lane_test::fail($sformatf(
                        "lane %0d tlast %b where %b was expected, pair %0d",
                        lane,
                        instance_tlast,
                        want.last,
                        passed_lasts
                        ));
      end
    end
    if (passed == 0) first_pass = cycle;
    last_pass = cycle;
    passed++;
    if (instance_tlast) begin
      if (passed_lasts < pairs.size() && !pairs[passed_lasts].error) begin
        schedule_frame(passed_lasts, $urandom_range(frame_delay_max, 1));
      end
      passed_lasts++;
    end
  endtask

  // With errors_ahead an error pair starts before the slots of the error pairs ahead of it have
  // passed. The instances never do that, but the status merge must count any number of owed pairs.
  function automatic bit only_errors_open();
    if (!errors_ahead || !pairs[started].error) return 1'b0;
    for (int unsigned pair = passed_lasts; pair < started; pair++) begin
      if (!pairs[pair].error) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pairs start in order once described and once the previous one has ended
  task automatic start_pairs();
    int unsigned held;
    while (started < described && (started <= passed_lasts || only_errors_open())) begin
      // Half the error frames leave soon after the pair's start, often before the framers reach
      // its end, and half much later
      if (pairs[started].error) begin
        if (errors_ahead || (!errors_late && $urandom_range(1, 0) == 0)) begin
          held = cycle < error_release ? error_release - cycle : 0;
          schedule_frame(started, held + $urandom_range(error_delay_max, 0));
        end else begin
          schedule_frame(started, $urandom_range(400, 50));
        end
      end
      started++;
    end
  endtask

  // dec_out: each frame's beats, the status on the last
  task automatic take_beat();
    pair_t pair;
    logic [LANES-1:0][DEC_USER_W-1:0] want;
    lane_flags_t [LANES-1:0] want_written;

    pair = pairs[frames[0].pair];
    if (beat + 1 < pair.beats) begin
      if (dec_out_tuser !== '0) lane_test::fail("dec_out_tuser not zero on a beat without tlast");
      if (events.written !== '0) lane_test::fail("flags written on a beat without tlast");
      beat++;
      return;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      want[lane] = pair.status[lane];
      want_written[lane] = pair.error ? '0 : pair.flags[lane];
      want[lane][STATUS_TLAST_EARLY_BIT] = want_written[lane].early;
      want[lane][STATUS_TLAST_MISSING_BIT] = want_written[lane].missing;
      if (want_written[lane] != '0) written_flags++;
    end
    if (dec_out_tuser !== want) begin
      lane_test::fail($sformatf(
                      "pair %0d: dec_out_tuser %h, expected %h", frames[0].pair, dec_out_tuser, want
                      ));
    end
    if (events.written !== want_written) begin
      lane_test::fail(
          $sformatf(
          "pair %0d: flags written %b, expected %b", frames[0].pair, events.written, want_written));
    end
    if (pair.error) begin
      error_frames++;
      if (dut_status.g_lane[0].empty) owed_frames++;
      else if (pair.flags[0] != '0) error_flags_dropped++;
    end
    frames.pop_front();
    frames_done++;
    beat = 0;
  endtask

  // Skew limits: a lane at most 64 slots ahead is never held back, one 65 ahead is
  task automatic check_skew();
    int ahead;
    for (int lane = 0; lane < LANES; lane++) begin
      ahead = int'(accepted[lane]) - int'(accepted[1-lane]);
      if (!llr_tready[lane]) begin
        if (llr_tvalid[lane]) tready_seen_low[lane] = 1'b1;
        if (ahead < int'(DESKEW_SLACK) + 1) begin
          lane_test::fail($sformatf("lane %0d held back at %0d slots ahead", lane, ahead));
        end
      end
    end
  endtask

  // Cycle by cycle: take the transfers of the cycle that ends, then drive the next one
  always @(posedge clk) begin
    cycle++;
    if (!rst_n || traffic_done()) last_progress = cycle;
    if (cycle - last_progress > WATCHDOG_CYCLES) begin
      $fatal(1, "no progress: %0d and %0d slots to send, %0d and %0d expected, %0d of %0d frames",
             to_send[0].size(), to_send[1].size(), expected[0].size(), expected[1].size(),
             frames_done, pairs.size());
    end

    if (rst_n) begin
      if (skew_check) check_skew();
      if (instance_tvalid && first_offer == 0) first_offer = cycle;

      if (length_push) begin
        void'(to_describe.pop_front());
        described++;
        last_progress = cycle;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (llr_tvalid[lane] && llr_tready[lane]) begin
          void'(to_send[lane].pop_front());
          if (accepted[0] + accepted[1] == 0) first_accept = cycle;
          accepted[lane]++;
          last_progress = cycle;
        end
      end

      if (instance_tvalid && instance_tready[0] && (instance_tready[1] || fault)) begin
        take_pair();
        last_progress = cycle;
      end
      start_pairs();

      if (dec_out_tvalid && dec_out_tready) begin
        take_beat();
        last_progress = cycle;
      end else if (events.written !== '0) begin
        lane_test::fail("flags written without a transfer on dec_out");
      end

      // A framer takes a slot only while its flag FIFO has room, so every pair that starts can end
      for (int lane = 0; lane < LANES; lane++) begin
        if (!flag_room[lane]) flag_full_seen |= 1 << lane;
        if (framer_emit[lane] && !flag_room[lane]) begin
          lane_test::fail($sformatf("lane %0d framer took a slot with its flag FIFO full", lane));
        end
      end
      // Pairs the status merge owes each lane
      owed_now[0] = 32'(dut_status.g_lane[0].owed_count_q);
      owed_now[1] = 32'(dut_status.g_lane[1].owed_count_q);
      for (int lane = 0; lane < LANES; lane++) begin
        if (owed_now[lane] > owed_most[lane]) owed_most[lane] = owed_now[lane];
      end

      // Cover points: a lane's count rising to two or more, and doing so above the other lane's
      for (int lane = 0; lane < LANES; lane++) begin
        bit owed_two;
        bit owed_behind;
        owed_two = owed_now[lane] >= 2;
        owed_behind = owed_two && owed_now[lane] > owed_now[1-lane];
        if (owed_two && !owed_two_before[lane]) owed_two_hits[lane]++;
        if (owed_behind && !owed_behind_before[lane]) owed_behind_hits[lane]++;
        owed_two_before[lane] = owed_two;
        owed_behind_before[lane] = owed_behind;
      end
    end else begin
      owed_two_before = '{default: 1'b0};
      owed_behind_before = '{default: 1'b0};
    end

    // Descriptors
    if (!rst_n || !(desc_valid && !length_push)) begin
      desc_valid  <= rst_n && to_describe.size() > 0 && $urandom_range(99, 0) >= desc_gap_percent;
      desc_length <= to_describe.size() > 0 ? FRAME_LEN_W'(to_describe[0]) : '0;
    end

    // LLR slots, with gaps and stalls of each lane alone
    for (int lane = 0; lane < LANES; lane++) begin
      if (llr_tvalid[lane] && !llr_tready[lane] && rst_n) continue;
      if (stall_left[lane] > 0) begin
        stall_left[lane]--;
      end else if ($urandom_range(999, 0) < lane_stall_per_mille[lane]) begin
        stall_left[lane] = $urandom_range(150, 30);
      end
      if (rst_n && to_send[lane].size() > 0 && cycle >= lane_start[lane] && stall_left[lane] == 0
          && (accepted[lane] < lane_pause_after[lane] || cycle >= lane_resume[lane])
          && $urandom_range(
              99, 0
          ) >= lane_gap_percent[lane]) begin
        llr_tvalid[lane] <= 1'b1;
        llr_tdata[lane]  <= to_send[lane][0].data;
        llr_tlast[lane]  <= to_send[lane][0].last;
      end else begin
        llr_tvalid[lane] <= 1'b0;
        llr_tdata[lane]  <= 'x;
        llr_tlast[lane]  <= 1'b0;
      end
    end

    // Instances ready together; after a fault lane 1's instance never is
    if (lone_ready) begin
      instance_tready <= 2'b01;
    end else if (split_ready) begin
      instance_tready <= LANES'($urandom());
    end else begin
      instance_tready <= {LANES{$urandom_range(99, 0) < ready_percent}};
    end

    // dec_out beats
    if (!rst_n || !(dec_out_tvalid && !dec_out_tready)) begin
      if (rst_n && frames.size() > 0 && frames[0].ready <= cycle) begin
        dec_out_tvalid <= 1'b1;
        dec_out_tlast <= beat + 1 == pairs[frames[0].pair].beats;
        lane_tuser <= beat + 1 == pairs[frames[0].pair].beats ? pairs[frames[0].pair].status : '0;
      end else begin
        dec_out_tvalid <= 1'b0;
        dec_out_tlast  <= 1'b0;
        lane_tuser     <= '0;
      end
    end
    dec_out_tready <= !hold_out && $urandom_range(99, 0) < out_ready_percent;
  end

  int unsigned random_pairs;

  initial begin
    errors = 0;
    cycle = 0;
    written_flags = 0;
    error_frames = 0;
    owed_frames = 0;
    error_flags_dropped = 0;
    flag_full_seen = 0;
    owed_two_before = '{default: 1'b0};
    owed_behind_before = '{default: 1'b0};
    owed_two_hits = '{default: 0};
    owed_behind_hits = '{default: 0};
    fault = 1'b0;
    desc_valid = 1'b0;
    llr_tvalid = '0;
    llr_tlast = '0;
    instance_tready = '0;
    dec_out_tvalid = 1'b0;
    dec_out_tlast = 1'b0;
    dec_out_tready = 1'b0;
    lane_tuser = '0;
    lane_test::clear_traffic();
    if (!$value$plusargs("pairs=%d", random_pairs)) random_pairs = RANDOM_PAIRS;

    lane_test::latency_phase();
    lane_test::rate_phase();
    lane_test::skew_phase(0, DESKEW_SLACK);
    lane_test::skew_phase(0, DESKEW_SLACK + 1);
    lane_test::skew_phase(1, DESKEW_SLACK);
    lane_test::skew_phase(1, DESKEW_SLACK + 1);
    lane_test::flag_fill_phase();
    lane_test::fault_phase();
    lane_test::split_ready_phase();
    lane_test::limits_phase();
    lane_test::random_phase(random_pairs, 1'b1);
    lane_test::random_phase(random_pairs, 1'b0);
    lane_test::owed_phase(1);
    lane_test::owed_phase(0);
    lane_test::owed_apart_phase(1);
    lane_test::owed_apart_phase(0);
    lane_test::late_error_phase();

    $display("%0d flags written, %0d error frames, %0d before their flags, %0d dropping flags",
             written_flags, error_frames, owed_frames, error_flags_dropped);
    if (flag_full_seen != 3) lane_test::fail("a flag FIFO never filled");
    if (owed_frames == 0) lane_test::fail("no error frame came before its pair's flags");
    if (error_flags_dropped == 0) lane_test::fail("no error frame dropped framing flags");
    for (int lane = 0; lane < LANES; lane++) begin
      if (owed_two_hits[lane] == 0) begin
        lane_test::fail($sformatf("the status merge never owed two pairs on lane %0d", lane));
      end
      $display("cover status_owed_two_lane%0d %0d", lane, owed_two_hits[lane]);
      $display("cover status_owed_two_behind_lane%0d %0d", lane, owed_behind_hits[lane]);
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
