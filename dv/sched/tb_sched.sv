// Testbench of the decoder front end: hv_frame_sched with hv_llr_ingress
module tb_sched
  import hv_pkg::*;
  import sched_ref_pkg::*;
#(
    parameter bit SHORTENING_EN = 1'b1,
    parameter bit STATS_EN = 1'b1
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned CHANNEL_DELAY = STAGES * STAGE_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned STALL_CYCLES = 1500;
  localparam int unsigned BURST_DESCRIPTORS = 14;
  localparam int unsigned UTILIZATION_FRAMES = 40;
  localparam int unsigned UTILIZATION_LENGTH = 256;
  localparam int unsigned SHORT_FRAMES = 100;
  localparam int unsigned NUMBERED_LENGTH = 64;
  localparam int unsigned MARKER_RUNS[2] = '{31, 32};
  localparam real UTILIZATION_TARGET = 0.98;

  typedef enum {
    MODE_RANDOM,
    MODE_INVALID_BURST,
    MODE_UTILIZATION
  } mode_e;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Ports and interfaces
  logic desc_tvalid;
  logic desc_tready;
  logic [DESC_W-1:0] desc_tdata;
  logic llr_tvalid;
  logic llr_tready;
  logic [LLR_SLOT_W-1:0] llr_tdata;
  logic llr_tlast;
  logic advance;
  logic credit;
  logic [BANK_W-1:0] active_bank;

  hv_table_if profile_table ();
  hv_bank_if bank ();
  hv_ingress_if ingress ();
  hv_flow_if flow ();
  hv_slot_if chain_in ();
  hv_channel_if channel ();

  assign flow.credit = credit;
  assign bank.active = active_bank;

  hv_frame_sched #(
      .SHORTENING_EN(SHORTENING_EN)
  ) dut_sched (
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
      .STATS_EN(STATS_EN)
  ) dut_ingress (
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

  // Table banks and the lookup port, answering one cycle after the request
  profile_t table_profile[BANKS][PROFILES];
  bit table_enabled[BANKS][PROFILES];
  logic response_valid_q;
  logic response_enabled_q;
  profile_t response_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= profile_table.request;
    end
    if (profile_table.request) begin
      response_enabled_q <= table_enabled[profile_table.bank][profile_table.profile];
      response_q <= table_profile[profile_table.bank][profile_table.profile];
    end
  end

  assign profile_table.response_valid = response_valid_q;
  assign profile_table.enabled = response_enabled_q;
  assign profile_table.compiled = response_q;

  // Test state
  frame_reference reference;
  mode_e mode;
  int unsigned frames_to_generate;
  int unsigned desc_gap_percent;
  int unsigned llr_gap_percent;
  int unsigned credit_low_percent;
  bit bank_changes;
  bit stall_credit;
  int unsigned reset_cycles_left;
  int unsigned errors;
  longint unsigned cycle;

  logic [DESC_W-1:0] desc_queue[$];
  accepted_slot_t llr_queue[$];

  bit commit_pending;
  bit inactive_written;
  bit swap_pending;
  bit releasing;
  bit first_transfer_check;
  bit desc_fired;
  bit llr_fired;
  bit stamp_check;
  logic [BANK_W-1:0] stamp_check_bank;
  bit credit_before;
  bit chain_moved;
  slot_tag_t control_tag_held;
  slot_tag_t chain_tag_expected;
  int unsigned control_tags_seen;
  bit between_frames;
  logic [SLOT_SYMBOLS-1:0] hard_queue[$];
  int unsigned idle_cycles;
  longint unsigned last_stall_cycle;
  int unsigned latency_checks;

  // Frame numbers and error markers seen while numbering is watched
  bit numbering;
  frame_number_t numbers_seen[$];
  int unsigned numbering_markers;

  // Utilization
  bit measuring;
  int unsigned measured_length;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned measured_slots;

  // Coverage of the interesting cases
  int unsigned seen_frames;
  int unsigned seen_markers;
  int unsigned seen_early;
  int unsigned seen_missing;
  int unsigned seen_no_data;
  int unsigned seen_shortened;
  int unsigned seen_empty;
  int unsigned seen_commits;
  int unsigned seen_table_writes;
  int unsigned seen_resets;

  // The testbench's tasks and functions are static methods of a class, because Verilator compiles
  // each of them once there, while it copies a module's task into every call
  class sched_test;
    static function automatic void fail(string message);
      errors++;
      if (errors <= 20) begin
        $display("ERROR at cycle %0d: %s", cycle, message);
      end
    endfunction

    static function automatic string describe(frame_record_t record);
      string text;
      text = $sformatf(
          "{error %b tag %h N %0d D %0d B %0d",
          record.error,
          record.tag,
          record.length,
          record.data_slots,
          record.bits
      );
      text = $sformatf(
          "%s forced slot %0d info %0d M %0d}",
          text,
          record.forced_slot,
          record.forced_info,
          record.profile.modulus
      );
      return text;
    endfunction

    static function automatic bit chance(int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    // Stimulus
    static function automatic llr_slot_t random_llr();
      llr_slot_t llr;
      for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
        llr[symbol] = chance(10) ? LLR_W'(1) << (LLR_W - 1) : LLR_W'($urandom);
      end
      return llr;
    endfunction

    static function automatic void queue_packet(int unsigned slots);
      for (int unsigned index = 0; index < slots; index++) begin
        accepted_slot_t slot;
        slot.llr  = random_llr();
        slot.last = index == slots - 1;
        llr_queue.push_back(slot);
      end
    endfunction

    // One descriptor and the LLR packet that goes with it. The packet is shaped after the profile
    // currently active, which may not be the one the frame gets: that only changes the case hit.
    static function automatic void queue_frame();
      descriptor_t descriptor = '0;
      profile_t profile;
      int unsigned memory;
      int unsigned information;
      int unsigned data_slots;
      longint unsigned capacity;
      int unsigned roll;
      bit valid;

      descriptor.tag = TAG_W'($urandom);
      descriptor.profile = PROFILE_W'($urandom_range(PROFILES - 1, 0));
      descriptor.reserved = 13'($urandom);
      profile = table_profile[active_bank][descriptor.profile];
      memory = int'(profile.modulus) - 1;
      information = slot_information_bits(profile.ksel);

      roll = $urandom_range(99, 0);
      if (mode == MODE_UTILIZATION) begin
        descriptor.length = FRAME_LEN_W'(measured_length);
      end else if (mode == MODE_INVALID_BURST || roll < 6) begin
        descriptor.length = chance(50) ? FRAME_LEN_W'($urandom_range(MIN_FRAME - 1, 0)) :
            FRAME_LEN_W'($urandom_range(8191, MAX_FRAME + 1));
      end else if (roll < 18) begin
        descriptor.length = FRAME_LEN_W'($urandom_range(memory + 2, MIN_FRAME));
      end else if (roll < 19) begin
        descriptor.length = FRAME_LEN_W'($urandom_range(MAX_FRAME, MAX_FRAME - 1));
      end else begin
        descriptor.length = FRAME_LEN_W'($urandom_range(160, MIN_FRAME));
      end

      data_slots = int'(descriptor.length) > memory ? int'(descriptor.length) - memory : 0;
      capacity = longint'(data_slots) * information;
      roll = $urandom_range(99, 0);
      if (roll < 45 || (mode != MODE_RANDOM && roll < 60)) begin
        descriptor.shorten = '0;
      end else if (roll < 80 || mode != MODE_RANDOM) begin
        descriptor.shorten = SHORTEN_W'($urandom_range(int'(capacity), 0));
      end else if (roll < 87) begin
        descriptor.shorten = SHORTEN_W'(capacity);
      end else if (roll < 95) begin
        descriptor.shorten = SHORTEN_W'(capacity + $urandom_range(200, 1));
      end else begin
        descriptor.shorten = SHORTEN_W'($urandom);
      end
      if (!SHORTENING_EN && mode == MODE_UTILIZATION) begin
        descriptor.shorten = '0;
      end
      desc_queue.push_back(descriptor);

      valid = table_enabled[active_bank][descriptor.profile] && int'(descriptor.length) >= MIN_FRAME
          && int'(descriptor.length) <= MAX_FRAME && longint'(descriptor.shorten) <= capacity
          && (SHORTENING_EN || descriptor.shorten == '0);
      roll = $urandom_range(99, 0);
      if (!valid) begin
        queue_packet($urandom_range(12, 1));
      end else if (mode == MODE_UTILIZATION || roll < 76) begin
        queue_packet(int'(descriptor.length));
      end else if (roll < 88) begin
        queue_packet($urandom_range(int'(descriptor.length) - 1, 1));
      end else begin
        queue_packet(int'(descriptor.length) + $urandom_range(8, 1));
      end
    endfunction

    static function automatic void write_table(int unsigned bank_index, int unsigned profile_index,
                                               bit enabled);
      table_profile[bank_index][profile_index] = random_profile();
      table_enabled[bank_index][profile_index] = enabled;
    endfunction

    static function automatic void flush_stimulus();
      desc_queue.delete();
      llr_queue.delete();
      desc_tvalid = 1'b0;
      llr_tvalid  = 1'b0;
      reference.flush();
      hard_queue.delete();
      chain_moved = 1'b0;
      control_tags_seen = 0;
      between_frames = 1'b1;
      stamp_check = 1'b0;
      commit_pending = 1'b0;
      swap_pending = 1'b0;
      inactive_written = 1'b0;
      active_bank = '0;
    endfunction

    // Inputs for the next clock edge
    static task automatic drive();
      logic [BANK_W-1:0] inactive_bank;

      if (reset_cycles_left > 0) begin
        rst_n = 1'b0;
        reset_cycles_left--;
        releasing = 1'b1;
        flush_stimulus();
        credit = 1'(chance(50));
        return;
      end
      rst_n = 1'b1;

      // Software rewrites the inactive bank in the first cycle it is unlocked and then commits it.
      // The commit waits for the bank to be free and compiles every profile of it anew. Both catch
      // a stamp released before its profile was copied.
      inactive_bank = ~active_bank;
      if (swap_pending) begin
        active_bank = ~active_bank;
        swap_pending = 1'b0;
        commit_pending = 1'b0;
        inactive_written = 1'b0;
        inactive_bank = ~active_bank;
        seen_commits++;
      end else if (commit_pending && !bank.in_use[inactive_bank]) begin
        for (int unsigned p = 0; p < PROFILES; p++) begin
          write_table(int'(inactive_bank), p, chance(85));
        end
        swap_pending = 1'b1;
      end else if (bank_changes && inactive_written && !commit_pending && chance(2)) begin
        commit_pending = 1'b1;
      end
      if (bank_changes && !commit_pending && !swap_pending && !bank.in_use[inactive_bank]) begin
        if (!inactive_written) begin
          for (int unsigned p = 0; p < PROFILES; p++) begin
            write_table(int'(inactive_bank), p, chance(85));
          end
          inactive_written = 1'b1;
          seen_table_writes++;
        end else if (chance(3)) begin
          write_table(int'(inactive_bank), $urandom_range(PROFILES - 1, 0), chance(85));
          seen_table_writes++;
        end
      end

      // Sources hold a beat until it is taken
      if (frames_to_generate > 0 && (desc_queue.size() < 4 || llr_queue.size() < 300)) begin
        queue_frame();
        frames_to_generate--;
      end
      if (desc_fired) begin
        desc_tvalid = 1'b0;
      end
      if (llr_fired) begin
        llr_tvalid = 1'b0;
      end
      if (!desc_tvalid && desc_queue.size() > 0 && (releasing || !chance(desc_gap_percent))) begin
        desc_tdata  = desc_queue.pop_front();
        desc_tvalid = 1'b1;
      end
      if (!llr_tvalid && llr_queue.size() > 0 && (releasing || !chance(llr_gap_percent))) begin
        accepted_slot_t slot = llr_queue.pop_front();
        llr_tdata  = slot.llr;
        llr_tlast  = slot.last;
        llr_tvalid = 1'b1;
      end
      first_transfer_check = releasing;
      releasing = 1'b0;

      credit_before = credit;
      credit = stall_credit ? 1'b0 : 1'(!chance(credit_low_percent));
    endtask

    // Checks of the cycle, with every input of the cycle applied
    static task automatic check();
      bit progress = 1'b0;

      desc_fired = desc_tvalid && desc_tready;
      llr_fired  = llr_tvalid && llr_tready;

      if (!rst_n) begin
        if (desc_tready || llr_tready) begin
          fail("tready high during reset");
        end
        chain_moved = 1'b0;
        return;
      end

      // Transfers
      if (first_transfer_check && !(desc_fired && llr_fired)) begin
        fail("no transfer on a stream in the first cycle after reset");
      end
      if (desc_fired) begin
        descriptor_t descriptor = desc_tdata;
        accepted_descriptor_t accepted;
        accepted.tag = descriptor.tag;
        accepted.profile_index = int'(descriptor.profile);
        accepted.length = int'(descriptor.length);
        accepted.shorten = int'(descriptor.shorten);
        accepted.stamp = int'(active_bank);
        accepted.enabled = table_enabled[active_bank][descriptor.profile];
        accepted.profile = table_profile[active_bank][descriptor.profile];
        reference.add_descriptor(accepted);
        progress = 1'b1;
      end
      if (llr_fired) begin
        accepted_slot_t slot;
        slot.llr = llr_tdata;
        slot.last = llr_tlast;
        slot.accepted_at = cycle;
        reference.add_slot(slot);
        progress = 1'b1;
        if (measuring) begin
          if (measured_slots == 0) begin
            first_accept_cycle = cycle;
          end
          last_accept_cycle = cycle;
          measured_slots++;
        end
      end

      // Bank stamps: set from the cycle after acceptance, and only while a descriptor with the
      // stamp waits for its frame to start
      if (stamp_check && !bank.in_use[stamp_check_bank]) begin
        fail($sformatf("in_use[%0d] low right after a descriptor with that stamp", stamp_check_bank
             ));
      end
      stamp_check = desc_fired;
      stamp_check_bank = active_bank;
      for (int b = 0; b < BANKS; b++) begin
        if (bank.in_use[b] && reference.unlaunched[b] == 0) begin
          fail($sformatf("in_use[%0d] high with no descriptor of that stamp waiting", b));
        end
      end

      // Advance and credit
      if (flow.advance_next && !credit) begin
        fail("advance_next without credit");
      end
      if (advance && !credit_before) begin
        fail("advance without credit in the cycle before");
      end

      // A slot presented on chain_in
      if (chain_moved) begin
        chain_slot_t expected;
        if (control_tags_seen >= 2 && chain_in.tag !== chain_tag_expected) begin
          fail("chain_in tag differs from the scheduler's tag two advances before");
        end
        if (chain_in.tag.valid || chain_in.tag.error || chain_in.record_valid) begin
          progress = 1'b1;
          if (!reference.next_slot(expected)) begin
            fail(reference.failure);
          end else begin
            if (chain_in.tag !== expected.tag) begin
              fail($sformatf("tag %p, expected %p", chain_in.tag, expected.tag));
            end
            if (chain_in.record_valid !== expected.record_valid) begin
              fail($sformatf(
                   "record_valid %b, expected %b", chain_in.record_valid, expected.record_valid));
            end else if (expected.record_valid && chain_in.record !== expected.record) begin
              fail($sformatf(
                   "record %s, expected %s%s",
                   describe(
                       chain_in.record
                   ),
                   describe(
                       expected.record
                   ),
                   chain_in.record.profile !== expected.record.profile ? ", profiles differ" : ""
                   ));
            end
            if (chain_in.posterior !== expected.posterior) begin
              fail($sformatf("posteriors of slot %0d differ", expected.tag.index));
            end

            // Latency from acceptance to chain_in. It is exact while the decoder advances every
            // cycle, for a slot that did not wait for its frame to start (slots 0 and 1 may).
            if (expected.from_input) begin
              longint unsigned latency = cycle - expected.accepted_at;
              bit exact = last_stall_cycle <= expected.accepted_at && expected.tag.index >= 2;
              if (latency < longint'(INGRESS_LATENCY)
                  || (exact && latency != longint'(INGRESS_LATENCY))) begin
                fail($sformatf("ingress latency %0d cycles at slot %0d", latency, expected.tag.index
                     ));
              end
              latency_checks += int'(exact);
            end
            if (numbering && chain_in.record_valid) begin
              if (chain_in.tag.first) begin
                numbers_seen.push_back(chain_in.record.number);
              end else begin
                numbering_markers++;
              end
            end
            seen_markers += int'(expected.tag.error);
            seen_frames += int'(expected.tag.first);
            seen_early += int'(expected.tag.tlast_early);
            seen_missing += int'(expected.tag.tlast_missing);
            if (expected.tag.first && expected.record.data_slots == '0) begin
              seen_no_data++;
            end
            if (expected.tag.first && int'(expected.record.bits) != int'(expected.record.data_slots)
                * slot_information_bits(
                    expected.record.profile.ksel
                )) begin
              seen_shortened++;
            end
          end
        end else begin
          seen_empty++;
          if (reference.in_frame) begin
            fail("empty slot inside a frame");
          end
        end

        // Channel hard decisions come back with the slot CHANNEL_DELAY advances later
        if (STATS_EN) begin
          logic [SLOT_SYMBOLS-1:0] hard;
          for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
            hard[symbol] = chain_in.posterior[symbol][POST_W-1];
          end
          hard_queue.push_back(hard);
          if (hard_queue.size() > CHANNEL_DELAY && channel.hard !== hard_queue.pop_front()) begin
            fail(
                "channel hard decisions differ from the slot presented CHANNEL_DELAY advances ago");
          end
        end else if (channel.hard !== '0) begin
          fail("channel hard decisions without statistics");
        end
      end

      // The advance of this cycle, and the next one between frames
      if (advance) begin
        chain_tag_expected = control_tag_held;
        control_tag_held   = ingress.tag;
        control_tags_seen++;
        between_frames = !(ingress.tag.valid && !ingress.tag.last);
      end
      if (between_frames && credit && !flow.advance_next) begin
        fail("no advance between frames although credit allows it");
      end
      chain_moved = advance;
      if (!advance) begin
        last_stall_cycle = cycle;
      end

      // Watchdog
      if (progress) begin
        idle_cycles = 0;
      end else if (!reference.idle() || desc_queue.size() > 0 || llr_queue.size() > 0) begin
        idle_cycles++;
        if (idle_cycles == WATCHDOG_CYCLES) begin
          fail($sformatf("no progress for %0d cycles", WATCHDOG_CYCLES));
        end
      end
    endtask

    // Phases
    static task automatic wait_until_drained(string phase);
      int unsigned quiet = 0;
      longint unsigned start = cycle;
      while (quiet < 20) begin
        @(negedge clk);
        #2;
        if (frames_to_generate == 0 && desc_queue.size() == 0 && !desc_tvalid
            && llr_queue.size() == 0 && !llr_tvalid && reference.idle() && !ingress.held_one) begin
          quiet++;
        end else begin
          quiet = 0;
        end
        if (cycle - start > 2_000_000 || errors > 20) begin
          fail($sformatf("%s did not drain", phase));
          return;
        end
      end
      if (!reference.settle_discards() || reference.slots.size() != 0) begin
        fail($sformatf(
             "%s left %0d LLR slots neither used nor discarded", phase, reference.slots.size()));
      end
      $display("%s done at cycle %0d", phase, cycle);
    endtask

    // Frame numbers across long runs of error markers: each frame takes the next number, and no
    // marker takes one
    static task automatic check_numbering();
      descriptor_t descriptor;
      int profile_index;
      int unsigned markers;

      profile_index = -1;
      for (int unsigned p = 0; p < PROFILES; p++) begin
        if (profile_index < 0 && table_enabled[active_bank][p]) begin
          profile_index = int'(p);
        end
      end
      if (profile_index < 0) begin
        write_table(int'(active_bank), 0, 1'b1);
        profile_index = 0;
      end

      numbers_seen.delete();
      numbering_markers = 0;
      numbering = 1'b1;
      markers = 0;
      for (int unsigned frame = 0; frame <= $size(MARKER_RUNS); frame++) begin
        descriptor = '0;
        descriptor.tag = TAG_W'($urandom);
        descriptor.profile = PROFILE_W'(profile_index);
        descriptor.length = FRAME_LEN_W'(NUMBERED_LENGTH);
        desc_queue.push_back(descriptor);
        queue_packet(NUMBERED_LENGTH);
        if (frame < $size(MARKER_RUNS)) begin
          repeat (MARKER_RUNS[frame]) begin
            descriptor = '0;
            descriptor.tag = TAG_W'($urandom);
            descriptor.length = FRAME_LEN_W'(MIN_FRAME - 1);
            desc_queue.push_back(descriptor);
            queue_packet(1);
          end
          markers += MARKER_RUNS[frame];
        end
      end
      wait_until_drained("frame numbers across error markers");
      numbering = 1'b0;

      $display("frame numbers %p around %0d error markers", numbers_seen, numbering_markers);
      if (numbers_seen.size() != $size(MARKER_RUNS) + 1 || numbering_markers != markers) begin
        fail($sformatf(
             "%0d frames and %0d error markers seen, expected %0d and %0d",
             numbers_seen.size(),
             numbering_markers,
             $size(
                 MARKER_RUNS
             ) + 1,
             markers
             ));
      end else begin
        for (int unsigned frame = 1; frame < numbers_seen.size(); frame++) begin
          if (numbers_seen[frame] != numbers_seen[frame-1] + 1'b1) begin
            fail($sformatf(
                 "frame number %0d after %0d and %0d error markers",
                 numbers_seen[frame],
                 numbers_seen[frame-1],
                 MARKER_RUNS[frame-1]
                 ));
          end
        end
      end
    endtask

    // Back-to-back frames from reset, with both streams always valid and credit always high
    static task automatic measure_utilization(int unsigned length, int unsigned frames);
      real utilization;
      longint unsigned cycles;

      measured_length = length;
      measured_slots = 0;
      measuring = 1'b1;
      frames_to_generate = frames;
      reset_cycles_left = 3;
      repeat (4) @(negedge clk);
      wait_until_drained($sformatf("%0d-slot frames", length));
      measuring = 1'b0;
      cycles = last_accept_cycle - first_accept_cycle + 1;
      utilization = real'(measured_slots) / real'(cycles);
      $display("utilization with %0d-slot frames: %0.2f%% (%0d slots in %0d cycles)", length,
               100.0 * utilization, measured_slots, cycles);
      if (utilization < UTILIZATION_TARGET) begin
        fail($sformatf("utilization below %0.0f%%", 100.0 * UTILIZATION_TARGET));
      end
    endtask
  endclass

  always @(negedge clk) begin
    cycle++;
    sched_test::drive();
    #1;
    sched_test::check();
  end

  initial begin
    int unsigned random_frames;
    bit covered;

    random_frames = 1000;
    void'($value$plusargs("frames=%d", random_frames));
    reference = new(SHORTENING_EN);
    errors = 0;
    cycle = 0;
    idle_cycles = 0;
    last_stall_cycle = 0;
    latency_checks = 0;
    measuring = 1'b0;
    measured_slots = 0;
    numbering = 1'b0;
    numbering_markers = 0;
    desc_fired = 1'b0;
    llr_fired = 1'b0;
    desc_tvalid = 1'b0;
    desc_tdata = '0;
    llr_tvalid = 1'b0;
    llr_tdata = '0;
    llr_tlast = 1'b0;
    credit = 1'b0;
    credit_before = 1'b0;
    control_tag_held = '0;
    chain_tag_expected = '0;
    stall_credit = 1'b0;
    seen_frames = 0;
    seen_markers = 0;
    seen_early = 0;
    seen_missing = 0;
    seen_no_data = 0;
    seen_shortened = 0;
    seen_empty = 0;
    seen_commits = 0;
    seen_table_writes = 0;
    seen_resets = 0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned p = 0; p < PROFILES; p++) begin
        sched_test::write_table(b, p, sched_test::chance(85));
      end
    end

    // Random traffic with two resets in its midst
    mode = MODE_RANDOM;
    bank_changes = 1'b1;
    desc_gap_percent = 30;
    llr_gap_percent = 20;
    credit_low_percent = 20;
    frames_to_generate = random_frames / 2;
    sched_test::flush_stimulus();
    rst_n = 1'b0;
    reset_cycles_left = 5;
    for (int unsigned round = 0; round < 2; round++) begin
      repeat ($urandom_range(
          6000, 1000
      )) begin
        @(negedge clk);
        if (cycle % 1000 == 0) begin
          desc_gap_percent = $urandom_range(2, 0) * 35;
          llr_gap_percent = $urandom_range(2, 0) * 30;
          credit_low_percent = $urandom_range(3, 0) * 30;
        end
      end
      reset_cycles_left = $urandom_range(4, 1);
      seen_resets++;
      frames_to_generate = random_frames / 2;
    end
    while (frames_to_generate > 0) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        desc_gap_percent = $urandom_range(2, 0) * 35;
        llr_gap_percent = $urandom_range(2, 0) * 30;
        credit_low_percent = $urandom_range(3, 0) * 30;
      end
    end
    sched_test::wait_until_drained("random traffic");

    // Invalid descriptors behind frames in flight while the egress grants no credit, then release
    bank_changes = 1'b0;
    desc_gap_percent = 0;
    llr_gap_percent = 0;
    credit_low_percent = 0;
    frames_to_generate = 3;
    repeat (100) @(negedge clk);
    mode = MODE_INVALID_BURST;
    stall_credit = 1'b1;
    frames_to_generate = BURST_DESCRIPTORS;
    repeat (STALL_CYCLES) @(negedge clk);
    stall_credit = 1'b0;
    sched_test::wait_until_drained("invalid burst with the egress stalled");

    sched_test::check_numbering();

    // Utilization with back-to-back frames of random profiles and the egress always ready: the
    // target with 256-slot frames, and no gap with the shortest frames either
    mode = MODE_UTILIZATION;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned p = 0; p < PROFILES; p++) begin
        sched_test::write_table(b, p, 1'b1);
      end
    end
    sched_test::measure_utilization(UTILIZATION_LENGTH, UTILIZATION_FRAMES);
    sched_test::measure_utilization(MIN_FRAME, SHORT_FRAMES);

    $display("frames %0d, error markers %0d, early tlast %0d, missing tlast %0d, D = 0 %0d",
             seen_frames, seen_markers, seen_early, seen_missing, seen_no_data);
    $display("shortened %0d, empty slots %0d, commits %0d, table writes %0d, resets %0d",
             seen_shortened, seen_empty, seen_commits, seen_table_writes, seen_resets);
    $display("slots with the ingress latency checked exactly: %0d", latency_checks);
    covered = latency_checks > UTILIZATION_FRAMES * UTILIZATION_LENGTH / 2;
    covered &= seen_markers > 0 && seen_early > 0 && seen_missing > 0;
    covered &= seen_commits > 0 && seen_table_writes > 0;
    covered &= seen_shortened > 0 || !SHORTENING_EN;
    covered &= seen_no_data > 0 || MAX_MEMORY < MIN_FRAME;
    if (!covered) begin
      sched_test::fail("a case was never reached");
    end

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
