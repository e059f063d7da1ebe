// Self-check of hv_syndrome and hv_egress behind a behavioural frame scheduler and stage chain
module tb_back
  import hv_pkg::*;
#(
    parameter bit STATS_EN = 1'b1,
    parameter bit SOFT_EN  = 1'b1
);

  localparam int unsigned FIRST_FRAMES = 160;
  localparam int unsigned SECOND_FRAMES = 40;
  localparam int unsigned PROFILES_PER_K = 2;
  localparam int unsigned IRREGULAR_PER_K = 2;
  localparam int unsigned QUEUE_LIMIT = 600;
  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam int unsigned MIN_MODULUS = 27;
  localparam int unsigned OUTPUT_DEPTH = 16;
  localparam int unsigned HELD_LEAD = OUTPUT_DEPTH - 1;

  typedef logic [SLOT_SYMBOLS-1:0] slot_bits_t;

  typedef struct {
    slot_tag_t tag;
    logic record_valid;
    frame_record_t record;
    posterior_slot_t posterior;
    slot_bits_t channel;
    ecc_flags_t ecc;
  } chain_slot_t;

  typedef struct packed {
    logic last;
    dec_status_t user;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic last;
    logic [SOFT_BEAT_W-1:0] data;
  } soft_beat_t;

  typedef struct {
    longint cycle;
    longint idle;
    bit clean;
  } latency_mark_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Units under test
  hv_flow_if flow ();
  hv_slot_if chain_out ();
  hv_channel_if channel ();
  hv_decision_if decision ();
  hv_event_if frame_events ();
  hv_event_if corrected_events ();

  logic dec_out_tvalid;
  logic dec_out_tready;
  logic [BEAT_W-1:0] dec_out_tdata;
  logic dec_out_tlast;
  logic [DEC_USER_W-1:0] dec_out_tuser;
  logic soft_out_tvalid;
  logic soft_out_tready;
  logic [SOFT_BEAT_W-1:0] soft_out_tdata;
  logic soft_out_tlast;

  hv_syndrome #(
      .STATS_EN(STATS_EN),
      .SOFT_EN (SOFT_EN)
  ) u_syndrome (
      .clk             (clk),
      .rst_n           (rst_n),
      .flow            (flow),
      .chain_out       (chain_out),
      .channel         (channel),
      .decision        (decision),
      .corrected_events(corrected_events)
  );

  hv_egress #(
      .SOFT_EN(SOFT_EN)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .flow           (flow),
      .decision       (decision),
      .dec_out_tvalid (dec_out_tvalid),
      .dec_out_tready (dec_out_tready),
      .dec_out_tdata  (dec_out_tdata),
      .dec_out_tlast  (dec_out_tlast),
      .dec_out_tuser  (dec_out_tuser),
      .soft_out_tvalid(soft_out_tvalid),
      .soft_out_tready(soft_out_tready),
      .soft_out_tdata (soft_out_tdata),
      .soft_out_tlast (soft_out_tlast),
      .events         (frame_events)
  );

  // Profiles
  profile_t profiles[$];
  int unsigned errors;

  // Scheduler: advances at random while the egress gives credit
  int unsigned stall_percent;
  int unsigned ready_percent;
  int unsigned soft_ready_percent;
  logic [6:0] stall_roll;
  logic advance;

  // Each output stream has its own stall generator
  always @(posedge clk) begin
    stall_roll <= 7'($urandom_range(99, 0));
    dec_out_tready <= $urandom_range(99, 0) < ready_percent;
    soft_out_tready <= $urandom_range(99, 0) < soft_ready_percent;
  end

  assign flow.advance_next = rst_n && flow.credit && 32'(stall_roll) >= stall_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= flow.advance_next;
    end
  end

  // Stage chain output
  chain_slot_t slot_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_out.tag <= '0;
      chain_out.record_valid <= 1'b0;
      chain_out.record <= '0;
      chain_out.posterior <= '0;
      chain_out.check <= '0;
      chain_out.ecc <= '0;
      channel.hard <= '0;
    end else if (advance) begin
      chain_slot_t slot;
      if (slot_queue.size() != 0) begin
        slot = slot_queue.pop_front();
      end else begin
        slot = empty_slot();
      end
      chain_out.tag <= slot.tag;
      chain_out.record_valid <= slot.record_valid;
      chain_out.record <= slot.record;
      chain_out.posterior <= slot.posterior;
      channel.hard <= slot.channel;
      chain_out.ecc <= slot.ecc;
    end
  end

  // Expected results
  beat_t expected_beats[$];
  soft_beat_t expected_soft[$];
  longint shift_frames[MAX_SOFT_SHIFT+1];
  longint soft_saturated;
  longint soft_zero_ones;
  longint full_magnitude;
  longint expected_frames;
  longint expected_uncorrectable;
  longint expected_invalid;
  longint expected_early;
  longint expected_missing;
  longint expected_ones;
  longint expected_zeros;
  longint expected_skipped;
  longint skipped_frames;
  longint whole_frames;

  // Irregular frames, and frames next to one of the other kind and another memory with no slot
  // between them
  bit neighbour_valid;
  profile_t neighbour_profile;
  longint irregular_frames;
  longint irregular_clean;
  longint irregular_shortened;
  longint irregular_no_data;
  longint mixed_neighbours;

  // Frames by the ECC flags of their status: none, corrected, uncorrectable, both
  longint ecc_frames[4];

  // A random frame or error marker with the spread of lengths and sizes the units must handle
  logic [TAG_W-1:0] next_tag;
  int unsigned frame_kinds[8];

  // Monitors
  slot_tag_t sent_tags[$];
  logic sent_record_valid[$];
  logic [TAG_W-1:0] sent_record_tag[$];
  slot_bits_t sent_hard[$];
  reliability_slot_t sent_reliability[$];
  logic [SOFT_SHIFT_W-1:0] chain_shift;
  stage_count_t chain_skipped;
  latency_mark_t latency_marks[$];
  longint cycle;
  longint idle_cycles;
  longint clean_since;
  bit clean;
  bit head_new;
  longint latency_checks;
  longint seen_frames;
  longint seen_uncorrectable;
  longint seen_invalid;
  longint seen_early;
  longint seen_missing;
  longint seen_ones;
  longint seen_zeros;
  longint seen_skipped;
  longint delivered_frames;
  longint delivered_invalid;
  longint hard_taken;
  longint soft_taken;
  longint soft_lead;
  longint hard_lead;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (dec_out_tvalid || soft_out_tvalid) begin
        fail("output tvalid high in reset");
      end
      sent_tags.delete();
      sent_record_valid.delete();
      sent_record_tag.delete();
      sent_hard.delete();
      sent_reliability.delete();
      latency_marks.delete();
      hard_taken = 0;
      soft_taken = 0;
      clean = 1'b0;
      head_new = 1'b1;
    end else begin
      // Decisions: each slot SYNDROME_LATENCY advances after the chain output
      if (advance) begin
        if (sent_tags.size() == SYNDROME_LATENCY) begin
          slot_tag_t tag;
          logic record_valid;
          logic [TAG_W-1:0] record_tag;
          slot_bits_t hard;
          reliability_slot_t reliability;
          tag = sent_tags.pop_front();
          record_valid = sent_record_valid.pop_front();
          record_tag = sent_record_tag.pop_front();
          hard = sent_hard.pop_front();
          reliability = sent_reliability.pop_front();
          if (decision.tag != tag || decision.record_valid != record_valid ||
              (record_valid && decision.record.tag != record_tag) ||
              (tag.valid && decision.hard != hard) ||
              (SOFT_EN && tag.valid && decision.reliability != reliability) ||
              (!SOFT_EN && decision.reliability != '0)) begin
            fail($sformatf(
                 "decision %p does not match the slot sent %0d advances earlier",
                 decision.tag,
                 SYNDROME_LATENCY
                 ));
          end
        end
        sent_tags.push_back(chain_out.tag);
        sent_record_valid.push_back(chain_out.record_valid);
        sent_record_tag.push_back(chain_out.record.tag);
        begin
          slot_bits_t hard;
          reliability_slot_t reliability;
          if (chain_out.record_valid) begin
            chain_shift   = chain_out.record.profile.soft_shift;
            chain_skipped = chain_out.record.skipped;
          end
          for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
            hard[symbol] = chain_out.posterior[symbol][POST_W-1];
            reliability[symbol] = chain_skipped != '0 ? RELIABILITY_W'(RELIABILITY_MAX) :
                RELIABILITY_W'(reliability_of(chain_out.posterior[symbol], 32'(chain_shift)));
          end
          sent_hard.push_back(hard);
          sent_reliability.push_back(reliability);
        end

        if ((decision.tag.valid && decision.tag.last) || decision.tag.error) begin
          latency_mark_t mark;
          mark.cycle = cycle;
          mark.idle  = idle_cycles;
          mark.clean = clean;
          latency_marks.push_back(mark);
        end
      end

      // dec_out against the expected beats
      if (dec_out_tvalid && dec_out_tlast && head_new) begin
        latency_mark_t mark;
        if (latency_marks.size() == 0) begin
          fail("tlast beat with no frame end seen at the decisions");
        end else begin
          mark = latency_marks.pop_front();
          if (mark.clean && clean && clean_since <= mark.cycle) begin
            longint latency;
            latency = cycle - mark.cycle - (idle_cycles - mark.idle);
            latency_checks++;
            if (latency != 64'(EGRESS_LATENCY)) begin
              fail($sformatf(
                   "tlast beat %0d cycles after its last slot, not counting %0d idle",
                   latency,
                   idle_cycles - mark.idle
                   ));
            end
          end
        end
      end

      seen_frames += frame_events.events.dec_frame;
      seen_uncorrectable += frame_events.events.dec_uncorrectable;
      seen_invalid += frame_events.events.dec_desc_invalid;
      seen_early += frame_events.events.dec_tlast_early;
      seen_missing += frame_events.events.dec_tlast_missing;
      seen_ones += 64'(corrected_events.corrected_ones);
      seen_zeros += 64'(corrected_events.corrected_zeros);
      seen_skipped += 64'(frame_events.events.dec_skipped);
      if (frame_events.corrected_ones != 0 || frame_events.corrected_zeros != 0 ||
          corrected_events.events != '0) begin
        fail("counts on the wrong event source");
      end

      if (dec_out_tvalid && dec_out_tready) begin
        beat_t beat;
        if (expected_beats.size() == 0) begin
          fail("beat with none expected");
        end else begin
          beat = expected_beats.pop_front();
          if (dec_out_tdata != beat.data || dec_out_tlast != beat.last ||
              dec_out_tuser != beat.user) begin
            fail($sformatf(
                 "beat %h last %b user %h, expected %h last %b user %h",
                 dec_out_tdata,
                 dec_out_tlast,
                 dec_out_tuser,
                 beat.data,
                 beat.last,
                 beat.user
                 ));
          end
          hard_taken++;
          if (beat.last) begin
            if (beat.user.desc_invalid) begin
              delivered_invalid++;
            end else begin
              delivered_frames++;
            end
            if (seen_frames < delivered_frames || seen_invalid < delivered_invalid) begin
              fail("frame left on dec_out before its event");
            end
          end
        end
      end

      // soft_out against the expected soft beats, and the lead of one stream over the other
      if (SOFT_EN && soft_out_tvalid && soft_out_tready) begin
        soft_beat_t soft_beat;
        if (expected_soft.size() == 0) begin
          fail("soft beat with none expected");
        end else begin
          soft_beat = expected_soft.pop_front();
          if (soft_out_tdata != soft_beat.data || soft_out_tlast != soft_beat.last) begin
            fail($sformatf(
                 "soft beat %h last %b, expected %h last %b",
                 soft_out_tdata,
                 soft_out_tlast,
                 soft_beat.data,
                 soft_beat.last
                 ));
          end
        end
        soft_taken++;
      end

      if (SOFT_EN) begin
        if (soft_taken - hard_taken > soft_lead) begin
          soft_lead = soft_taken - hard_taken;
        end
        if (hard_taken - soft_taken > hard_lead) begin
          hard_lead = hard_taken - soft_taken;
        end
        if (soft_taken - hard_taken > longint'(OUTPUT_DEPTH) ||
            hard_taken - soft_taken > longint'(OUTPUT_DEPTH)) begin
          fail($sformatf("%0d hard and %0d soft beats taken", hard_taken, soft_taken));
        end
      end

      // With both streams ready since both were empty, the two FIFOs hold the same beats
      if (SOFT_EN && clean && (soft_out_tvalid != dec_out_tvalid ||
                               soft_out_tlast != dec_out_tlast)) begin
        fail("soft_out apart from dec_out while both are ready");
      end

      head_new = !dec_out_tvalid || dec_out_tready;
      if (!dec_out_tready || (SOFT_EN && !soft_out_tready)) begin
        clean = 1'b0;
      end else if (!dec_out_tvalid && !soft_out_tvalid && !clean) begin
        clean = 1'b1;
        clean_since = cycle;
      end
    end

    if (!SOFT_EN && (soft_out_tvalid || soft_out_tdata != '0 || soft_out_tlast)) begin
      fail("soft_out active without the soft output");
    end

    if (!advance) begin
      idle_cycles++;
    end
    cycle++;
  end

  // Traffic modes: output stalls from none to heavy on each stream, and decoder stalls. Every third
  // mode holds one output stream, each in turn, while the other runs ahead.
  bit modes_running;

  // The testbench's tasks and functions are static methods of a class, because Verilator compiles
  // each of them once there, while it copies a module's task into every call. Those that the
  // clocked blocks call stay in the module, where Verilator orders their reads against the units'
  // registers.
  class back_test;
    static function automatic bit is_parity(ksel_e ksel, int unsigned column);
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (column == parity_column(ksel, row)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Present entries of a column and of a row
    static function automatic int unsigned column_degree(profile_t profile, int unsigned column);
      int unsigned degree = 0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        degree += entry_present(profile.rotation[row][column]);
      end
      return degree;
    endfunction

    static function automatic int unsigned row_degree(profile_t profile, int unsigned row);
      int unsigned degree = 0;
      for (int unsigned column = 0; column < columns_of(profile.ksel); column++) begin
        degree += entry_present(profile.rotation[row][column]);
      end
      return degree;
    endfunction

    static function automatic bit is_irregular(profile_t profile);
      for (int unsigned column = 0; column < columns_of(profile.ksel); column++) begin
        if (column_degree(profile, column) != ROWS) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Number of the first table rule the profile breaks, 0 when it keeps them all
    static function automatic int unsigned broken_rule(profile_t profile);
      int unsigned columns;
      int unsigned delta;
      if (!ksel_supported(
              profile.ksel
          ) || 32'(profile.modulus) < 2 || 32'(profile.modulus) > MAX_MODULUS ||
              32'(profile.soft_shift) > MAX_SOFT_SHIFT) begin
        return 1;
      end
      columns = columns_of(profile.ksel);
      delta   = delta_of(profile.ksel);
      for (int unsigned row = 0; row < ROWS; row++) begin
        for (int unsigned column = 0; column < columns; column++) begin
          if ((entry_present(
                  profile.rotation[row][column]
              ) && 32'(profile.rotation[row][column]) >= delta) ||
                  32'(profile.delay[row][column]) >= 32'(profile.modulus)) begin
            return 1;
          end
        end
      end
      for (int unsigned parity = 0; parity < ROWS; parity++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          if ((profile.delay[row][parity_column(
                  profile.ksel, parity
              )] == 0) != (row == parity)) begin
            return 2;
          end
        end
      end
      for (int unsigned column = 0; column < columns; column++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          int unsigned delay = 32'(profile.delay[row][column]);
          if (delay != 0 && delay < SPACING) begin
            return 3;
          end
          for (int unsigned other = 0; other < row; other++) begin
            int unsigned other_delay = 32'(profile.delay[other][column]);
            if (delay != 0 && other_delay != 0 &&
                (delay > other_delay ? delay - other_delay : other_delay - delay) < SPACING) begin
              return 3;
            end
          end
        end
      end
      for (int unsigned column = 0; column < columns; column++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          int unsigned delay = 32'(profile.delay[row][column]);
          if (delay % 4 == 0 && delay != 0) begin
            return 4;
          end
          for (int unsigned other = 0; other < row; other++) begin
            if (32'(profile.delay[other][column]) % 4 == delay % 4) begin
              return 4;
            end
          end
        end
      end
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (!entry_present(profile.rotation[row][parity_column(profile.ksel, row)])) begin
          return 5;
        end
      end
      for (int unsigned column = 0; column < columns; column++) begin
        if (column_degree(profile, column) < 2) begin
          return 6;
        end
      end
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (row_degree(profile, row) < 2) begin
          return 7;
        end
      end
      return 0;
    endfunction

    // A legal profile with random delays and rotations
    static function automatic profile_t random_profile(ksel_e ksel, int unsigned modulus);
      profile_t profile;
      int unsigned columns = columns_of(ksel);
      int unsigned delta = delta_of(ksel);
      profile = '0;
      profile.ksel = ksel;
      profile.modulus = MODULUS_W'(modulus);
      profile.offset = OFFSET_W'($urandom_range(7, 0));
      profile.soft_shift = SOFT_SHIFT_W'($urandom_range(MAX_SOFT_SHIFT, 0));
      for (int unsigned column = 0; column < columns; column++) begin
        int zero_row;
        int unsigned attempts = 0;
        bit done = 1'b0;
        if (is_parity(ksel, column)) begin
          zero_row = -1;
          for (int unsigned row = 0; row < ROWS; row++) begin
            if (parity_column(ksel, row) == column) begin
              zero_row = row;
            end
          end
        end else if (modulus > 40 && $urandom_range(3, 0) == 0) begin
          zero_row = -1;
        end else begin
          zero_row = $urandom_range(ROWS - 1, 0);
        end
        while (!done) begin
          int unsigned delay[ROWS];
          done = 1'b1;
          attempts++;
          if (attempts > 100000) begin
            $fatal(1, "no delays found for column %0d with modulus %0d", column, modulus);
          end
          for (int row = 0; row < ROWS; row++) begin
            if (row == zero_row) begin
              delay[row] = 0;
            end else begin
              do begin
                delay[row] = $urandom_range(modulus - 1, SPACING);
              end while (delay[row] % 4 == 0);
            end
          end
          for (int row = 0; row < ROWS; row++) begin
            for (int other = 0; other < row; other++) begin
              if (delay[row] % 4 == delay[other] % 4 ||
                  (delay[row] != 0 && delay[other] != 0 &&
                   (delay[row] > delay[other] ? delay[row] - delay[other] :
                    delay[other] - delay[row]) < SPACING)) begin
                done = 1'b0;
              end
            end
          end
          if (done) begin
            for (int row = 0; row < ROWS; row++) begin
              profile.delay[row][column] = DELAY_W'(delay[row]);
            end
          end
        end
        for (int unsigned row = 0; row < ROWS; row++) begin
          profile.rotation[row][column] = ROT_W'($urandom_range(delta - 1, 0));
        end
      end
      return profile;
    endfunction

    // A legal profile with about every second column down to degree 2. Each column loses at most
    // one entry and never its parity entry, so only the row rule needs another draw.
    static function automatic profile_t irregular_profile(ksel_e ksel, int unsigned modulus);
      profile_t regular = random_profile(ksel, modulus);
      profile_t profile;
      int unsigned attempts = 0;
      do begin
        attempts++;
        if (attempts > 1000) begin
          $fatal(1, "no irregular profile found for K = %0d", columns_of(ksel));
        end
        profile = regular;
        for (int unsigned column = 0; column < columns_of(ksel); column++) begin
          int unsigned row = $urandom_range(ROWS - 1, 0);
          if ($urandom_range(1, 0) == 0 && column != parity_column(ksel, row)) begin
            profile.rotation[row][column] = ABSENT_ROTATION;
          end
        end
      end while (!is_irregular(
          profile
      ) || broken_rule(
          profile
      ) != 0);
      return profile;
    endfunction

    // A profile in the table word format, delays reduced modulo M
    static function automatic bit read_profile(string path, output profile_t profile);
      logic [31:0] words[PROFILE_WORDS];
      logic [31:0] config_word;
      int file = $fopen(path, "r");
      if (file == 0) begin
        $fatal(1, "cannot open %s", path);
      end
      $fclose(file);
      foreach (words[index]) begin
        words[index] = 'x;
      end
      $readmemh(path, words);
      profile = '0;
      config_word = words[0];
      if ($isunknown(config_word)) begin
        $fatal(1, "%s: no configuration word", path);
      end
      profile.ksel = ksel_e'(config_word[5:4]);
      profile.modulus = config_word[14:8];
      profile.offset = config_word[18:16];
      profile.soft_shift = config_word[22:20];
      if (config_word[0] == 1'b0 || !ksel_supported(
              profile.ksel
          ) || profile.modulus < 2 || 32'(profile.modulus) > MAX_MODULUS) begin
        return 1'b0;
      end
      for (int unsigned row = 0; row < ROWS; row++) begin
        for (int unsigned column = 0; column < MAX_COLUMNS; column++) begin
          int unsigned byte_index = 4 + MAX_COLUMNS * row + column;
          int unsigned entry = MAX_COLUMNS * row + column;
          int unsigned mother = 32'(words[byte_index/4][8*(byte_index%4)+:8]);
          logic [31:0] rotation_word = words[19+entry/6];
          profile.delay[row][column] = DELAY_W'(mother % profile.modulus);
          profile.rotation[row][column] = rotation_word[5*(entry%6)+:5];
        end
      end
      for (int unsigned column = columns_of(profile.ksel); column < MAX_COLUMNS; column++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          profile.delay[row][column] = '0;
          profile.rotation[row][column] = '0;
        end
      end
      return 1'b1;
    endfunction

    static function automatic logic [SOFT_W-1:0] soft_of(posterior_t posterior, int unsigned shift);
      int level = reliability_of(posterior, shift);
      return SOFT_W'($signed(posterior) < 0 ? -level : level);
    endfunction

    static function automatic int unsigned count_ones(slot_bits_t bits);
      int unsigned count = 0;
      for (int unsigned index = 0; index < SLOT_SYMBOLS; index++) begin
        count += bits[index];
      end
      return count;
    endfunction

    static function automatic int unsigned syndrome_weight(profile_t profile, slot_bits_t hard[],
                                                           int unsigned length);
      int unsigned columns = columns_of(profile.ksel);
      int unsigned delta = delta_of(profile.ksel);
      int unsigned weight = 0;
      for (int check_slot = 0; check_slot < int'(length); check_slot++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          for (int unsigned lane = 0; lane < delta; lane++) begin
            logic parity = 1'b0;
            for (int unsigned column = 0; column < columns; column++) begin
              int slot = check_slot - int'(profile.delay[row][column]);
              if (slot >= 0 && entry_present(profile.rotation[row][column])) begin
                parity ^= hard[slot][column*delta+(lane+32'(profile.rotation[row][column]))%delta];
              end
            end
            weight += parity;
          end
        end
      end
      return weight;
    endfunction

    static function automatic void add_gap(int unsigned slots);
      repeat (slots) slot_queue.push_back(empty_slot());
      if (slots != 0) begin
        neighbour_valid = 1'b0;
      end
    endfunction

    static function automatic void add_marker(logic [TAG_W-1:0] tag);
      chain_slot_t slot = empty_slot();
      beat_t beat;
      slot.tag.error = 1'b1;
      slot.record_valid = 1'b1;
      slot.record.error = 1'b1;
      slot.record.tag = tag;
      slot.ecc = random_flags(2);
      slot_queue.push_back(slot);
      neighbour_valid = 1'b0;

      beat = '0;
      beat.last = 1'b1;
      beat.user.tag = tag;
      beat.user.desc_invalid = 1'b1;
      expected_beats.push_back(beat);
      if (SOFT_EN) begin
        expected_soft.push_back('{last: 1'b1, data: '0});
      end
      expected_invalid++;
    endfunction

    // One frame: encoded from the specification, a few decisions flipped, and its expected output
    static function automatic void add_frame(profile_t profile, int unsigned length,
                                             int unsigned shorten, bit early, bit missing,
                                             int unsigned flips, logic [TAG_W-1:0] tag);
      int unsigned columns = columns_of(profile.ksel);
      int unsigned delta = delta_of(profile.ksel);
      int unsigned info_bits = info_bits_of(profile.ksel);
      int unsigned memory = 32'(profile.modulus) - 1;
      int unsigned data_slots = length > memory ? length - memory : 0;
      int unsigned bits = data_slots * info_bits - shorten;
      int unsigned weight;
      int unsigned beats;
      int unsigned info_symbol[$];
      int unsigned shift = $urandom_range(MAX_SOFT_SHIFT, 0);
      int unsigned ecc_odds = $urandom_range(
          2, 0
      ) == 0 ? 0 : $urandom_range(
          4 * length, length / 2
      );
      int unsigned skipped = $urandom_range(2, 0) == 0 ? $urandom_range(STAGES - 1, 1) : 0;
      ecc_flags_t frame_ecc = '0;
      slot_bits_t code[];
      slot_bits_t hard[];
      posterior_slot_t posterior[];
      frame_record_t record;

      for (int unsigned column = 0; column < columns; column++) begin
        if (!is_parity(profile.ksel, column)) begin
          for (int unsigned lane = 0; lane < delta; lane++) begin
            info_symbol.push_back(column * delta + lane);
          end
        end
      end

      // Encoder
      code = new[length];
      for (int slot = 0; slot < int'(length); slot++) begin
        code[slot] = '0;
        for (int unsigned position = 0; position < info_bits; position++) begin
          if (slot * info_bits + position < bits) begin
            code[slot][info_symbol[position]] = 1'($urandom_range(1, 0));
          end
        end
        for (int unsigned row = 0; row < ROWS; row++) begin
          int unsigned parity = parity_column(profile.ksel, row);
          for (int unsigned lane = 0; lane < delta; lane++) begin
            logic sum = 1'b0;
            for (int unsigned column = 0; column < columns; column++) begin
              int source = slot - int'(profile.delay[row][column]);
              if (column != parity && source >= 0 && entry_present(
                      profile.rotation[row][column]
                  )) begin
                sum ^= code[source][column*delta+(lane+32'(profile.rotation[row][column]))%delta];
              end
            end
            code[slot][parity*delta+(lane+32'(profile.rotation[row][parity]))%delta] = sum;
          end
        end
      end

      if (syndrome_weight(profile, code, length) != 0) begin
        $fatal(1, "testbench encoder: codeword of K = %0d breaks its checks", columns);
      end

      hard = new[length];
      foreach (code[slot]) begin
        hard[slot] = code[slot];
      end
      repeat (flips) begin
        int unsigned slot = $urandom_range(length - 1, 0);
        int unsigned symbol = $urandom_range(SLOT_SYMBOLS - 1, 0);
        hard[slot][symbol] = !hard[slot][symbol];
      end
      weight = syndrome_weight(profile, hard, length);
      posterior = new[length];
      foreach (hard[slot]) begin
        posterior[slot] = posterior_of(hard[slot]);
      end

      // Chain slots
      record = '0;
      record.tag = tag;
      record.length = FRAME_LEN_W'(length);
      record.data_slots = FRAME_LEN_W'(data_slots);
      record.bits = BITS_W'(bits);
      record.forced_slot = SLOT_INDEX_W'(bits / info_bits);
      record.forced_info = INFO_W'(bits % info_bits);
      record.profile = profile;
      record.profile.soft_shift = SOFT_SHIFT_W'(shift);
      record.skipped = STAGE_COUNT_W'(skipped);
      shift_frames[shift]++;

      for (int unsigned slot = 0; slot < length; slot++) begin
        chain_slot_t chain_slot;
        slot_bits_t  channel_hard = random_bits();
        chain_slot.tag = '0;
        chain_slot.tag.valid = 1'b1;
        chain_slot.tag.first = slot == 0;
        chain_slot.tag.last = slot == length - 1;
        chain_slot.tag.tlast_early = slot == length - 1 && early;
        chain_slot.tag.tlast_missing = slot == length - 1 && missing;
        chain_slot.tag.index = SLOT_INDEX_W'(slot);
        chain_slot.record_valid = slot == 0;
        chain_slot.record = slot == 0 ? record : random_record();
        chain_slot.posterior = posterior[slot];
        chain_slot.channel = channel_hard;
        chain_slot.ecc = ecc_odds == 0 ? '0 : random_flags(ecc_odds);
        frame_ecc |= chain_slot.ecc;
        slot_queue.push_back(chain_slot);
        if (STATS_EN) begin
          expected_ones += 64'(count_ones(channel_hard & ~hard[slot]));
          expected_zeros += 64'(count_ones(~channel_hard & hard[slot]));
        end
      end

      // Beats
      beats = bits == 0 ? 1 : (bits + BEAT_W - 1) / BEAT_W;
      for (int unsigned index = 0; index < beats; index++) begin
        beat_t beat = '0;
        soft_beat_t soft_beat = '0;
        for (int unsigned offset = 0; offset < BEAT_W; offset++) begin
          int unsigned frame_bit = index * BEAT_W + offset;
          if (frame_bit < bits) begin
            int unsigned slot = frame_bit / info_bits;
            int unsigned symbol = info_symbol[frame_bit%info_bits];
            logic [SOFT_W-1:0] value = skipped == 0 ? soft_of(
                posterior[slot][symbol], shift
            ) : hard[slot][symbol] ? SOFT_W'(-RELIABILITY_MAX) : SOFT_W'(RELIABILITY_MAX);
            beat.data[offset] = hard[slot][symbol];
            soft_beat.data[SOFT_W*offset+:SOFT_W] = value;
            soft_saturated += value == SOFT_W'(RELIABILITY_MAX) || value == SOFT_W'(-RELIABILITY_MAX);
            soft_zero_ones += value == '0 && hard[slot][symbol];
            full_magnitude += posterior[slot][symbol] == POST_W'(POST_MAX) ||
                posterior[slot][symbol] == POST_W'(-POST_MAX);
          end
        end
        soft_beat.last = index == beats - 1;
        if (SOFT_EN) begin
          expected_soft.push_back(soft_beat);
        end
        if (index == beats - 1) begin
          beat.last = 1'b1;
          beat.user.tag = tag;
          beat.user.uncorrectable = weight != 0;
          beat.user.tlast_early = early;
          beat.user.tlast_missing = missing;
          beat.user.ecc_corrected = frame_ecc.corrected;
          beat.user.ecc_uncorrectable = frame_ecc.uncorrectable;
          beat.user.syndrome_weight = WEIGHT_W'(weight);
          beat.user.stages = STAGE_COUNT_W'(STAGES - skipped);
        end
        expected_beats.push_back(beat);
      end

      if (is_irregular(profile)) begin
        irregular_frames++;
        irregular_clean += flips == 0;
        irregular_shortened += shorten != 0 && bits != 0;
        irregular_no_data += data_slots == 0;
      end
      if (neighbour_valid && is_irregular(
              profile
          ) != is_irregular(
              neighbour_profile
          ) && profile.modulus != neighbour_profile.modulus) begin
        mixed_neighbours++;
      end
      neighbour_valid   = 1'b1;
      neighbour_profile = profile;

      expected_frames++;
      expected_uncorrectable += weight != 0;
      expected_early += early;
      expected_missing += missing;
      expected_skipped += 64'(skipped);
      if (skipped != 0) begin
        skipped_frames++;
      end else begin
        whole_frames++;
      end
      ecc_frames[frame_ecc]++;
    endfunction

    static function automatic void add_random_frame();
      profile_t profile = profiles[$urandom_range(profiles.size()-1, 0)];
      int unsigned info_bits = info_bits_of(profile.ksel);
      int unsigned memory = 32'(profile.modulus) - 1;
      int unsigned length;
      int unsigned data_slots;
      int unsigned capacity;
      int unsigned shorten;
      int unsigned kind;

      add_gap($urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : 0);
      next_tag++;

      if ($urandom_range(9, 0) == 0) begin
        frame_kinds[0]++;
        add_marker(next_tag);
        return;
      end

      // Lengths around the tail, so that frames without data stay a small share
      unique case ($urandom_range(
          9, 0
      ))
        0: length = MIN_FRAME;
        1, 2, 3: length = memory + $urandom_range(150, 40);
        default: length = memory + $urandom_range(40, 1);
      endcase
      if (length < MIN_FRAME) begin
        length = MIN_FRAME;
      end
      data_slots = length > memory ? length - memory : 0;
      capacity = data_slots * info_bits;

      // Shortening: none, all, B up to one beat, B a whole number of beats, or any
      kind = capacity == 0 ? 2 : $urandom_range(5, 1);
      unique case (kind)
        1: shorten = 0;
        2: shorten = capacity;
        3: shorten = capacity - $urandom_range(capacity < BEAT_W ? capacity : BEAT_W, 1);
        4: shorten = capacity - BEAT_W * $urandom_range(capacity / BEAT_W, 0);
        default: shorten = $urandom_range(capacity, 0);
      endcase
      frame_kinds[kind]++;
      if (capacity - shorten > BEAT_W) begin
        frame_kinds[6]++;
      end

      add_frame(profile, length, shorten, $urandom_range(9, 0) == 0, $urandom_range(9, 0) == 0,
                $urandom_range(2, 0) == 0 ? 0 : $urandom_range(4, 1), next_tag);
    endfunction

    // Every irregular profile between two frames of a regular one of another memory, with no slot
    // between them: a shortened frame and, where m_s allows it, one with N <= m_s. No decision is
    // flipped, so each of these frames must have zero syndrome weight.
    static function automatic int unsigned data_length(profile_t profile);
      int unsigned length = 32'(profile.modulus) - 1 + $urandom_range(40, 1);
      return length < MIN_FRAME ? MIN_FRAME : length;
    endfunction

    static task automatic add_irregular_mix();
      foreach (profiles[index]) begin
        profile_t profile = profiles[index];
        profile_t partners[$];
        profile_t partner;
        int unsigned memory = 32'(profile.modulus) - 1;
        int unsigned length;
        if (!is_irregular(profile)) begin
          continue;
        end
        partners =
            profiles.find(other) with (!is_irregular(other) && other.modulus != profile.modulus);
        if (partners.size() == 0) begin
          fail($sformatf("no regular profile with a memory other than %0d", memory));
          continue;
        end
        partner = partners[$urandom_range(partners.size()-1, 0)];
        while (slot_queue.size() > QUEUE_LIMIT) begin
          @(posedge clk);
        end

        next_tag++;
        add_frame(partner, data_length(partner), 0, 1'b0, 1'b0, 0, next_tag);
        length = data_length(profile);
        next_tag++;
        add_frame(profile, length, $urandom_range(
                  (length - memory) * info_bits_of(profile.ksel) - 1, 1), 1'b0, 1'b0, 0, next_tag);
        if (memory >= MIN_FRAME) begin
          next_tag++;
          add_frame(profile, $urandom_range(memory, MIN_FRAME), 0, 1'b0, 1'b0, 0, next_tag);
        end
        next_tag++;
        add_frame(partner, data_length(partner), 0, 1'b0, 1'b0, 0, next_tag);
      end
    endtask

    static function automatic int unsigned random_ready();
      unique case ($urandom_range(
          4, 0
      ))
        0, 1: return 100;
        2: return 70;
        3: return 30;
        default: return 5;
      endcase
    endfunction

    static task automatic clear_counts();
      expected_beats.delete();
      expected_soft.delete();
      slot_queue.delete();
      expected_frames = 0;
      expected_uncorrectable = 0;
      expected_invalid = 0;
      expected_early = 0;
      expected_missing = 0;
      expected_ones = 0;
      expected_zeros = 0;
      expected_skipped = 0;
      neighbour_valid = 1'b0;
      seen_frames = 0;
      seen_uncorrectable = 0;
      seen_invalid = 0;
      seen_early = 0;
      seen_missing = 0;
      seen_ones = 0;
      seen_zeros = 0;
      seen_skipped = 0;
      delivered_frames = 0;
      delivered_invalid = 0;
    endtask

    static task automatic run_frames(int unsigned frames, bit mix);
      longint start = cycle;
      modes_running = 1'b1;
      if (mix) begin
        add_irregular_mix();
      end
      for (int unsigned frame = 0; frame < frames; frame++) begin
        while (slot_queue.size() > QUEUE_LIMIT) begin
          @(posedge clk);
        end
        add_random_frame();
      end
      while (slot_queue.size() != 0 || expected_beats.size() != 0 || expected_soft.size() != 0) begin
        @(posedge clk);
        if (cycle - start > 64'(TIMEOUT_CYCLES)) begin
          $fatal(1, "timeout with %0d slots, %0d beats and %0d soft beats outstanding",
                 slot_queue.size(), expected_beats.size(), expected_soft.size());
        end
      end
      modes_running = 1'b0;
      ready_percent = 100;
      soft_ready_percent = 100;
      repeat (20) @(posedge clk);
    endtask

    static task automatic compare_counts(string name, longint seen, longint expected);
      $display("%s: %0d", name, seen);
      if (seen != expected) begin
        fail($sformatf("%s counted %0d, expected %0d", name, seen, expected));
      end
    endtask

    // Absent entries of every kind, and the irregular frames that the runs must have sent
    static task automatic check_irregular_cover();
      int unsigned absent_current = 0;
      int unsigned absent_parity = 0;
      bit long_memory = 1'b0;
      foreach (profiles[index]) begin
        profile_t profile = profiles[index];
        if (!is_irregular(profile)) begin
          continue;
        end
        long_memory |= 32'(profile.modulus) - 1 >= MIN_FRAME;
        for (int unsigned column = 0; column < columns_of(profile.ksel); column++) begin
          for (int unsigned row = 0; row < ROWS; row++) begin
            if (!entry_present(profile.rotation[row][column])) begin
              absent_current += profile.delay[row][column] == '0;
              absent_parity += is_parity(profile.ksel, column);
            end
          end
        end
      end
      $display("absent entries of delay 0 %0d, in parity columns %0d", absent_current,
               absent_parity);
      $display("irregular frames %0d, unflipped %0d, shortened %0d, N <= m_s %0d",
               irregular_frames, irregular_clean, irregular_shortened, irregular_no_data);
      $display("frames next to the other kind with another memory %0d", mixed_neighbours);
      if (absent_current == 0 || absent_parity == 0) begin
        fail("no absent entry of delay 0 or no absent entry in a parity column");
      end
      if (irregular_clean == 0 || irregular_shortened == 0 || mixed_neighbours == 0 ||
          (long_memory && irregular_no_data == 0)) begin
        fail("an irregular frame kind was not sent");
      end
    endtask

    static task automatic check_counts();
      compare_counts("frames", seen_frames, expected_frames);
      compare_counts("uncorrectable", seen_uncorrectable, expected_uncorrectable);
      compare_counts("invalid", seen_invalid, expected_invalid);
      compare_counts("early", seen_early, expected_early);
      compare_counts("missing", seen_missing, expected_missing);
      compare_counts("corrected ones", seen_ones, expected_ones);
      compare_counts("corrected zeros", seen_zeros, expected_zeros);
      compare_counts("skipped stages", seen_skipped, expected_skipped);
    endtask
  endclass

  function automatic slot_bits_t random_bits();
    slot_bits_t bits;
    for (int unsigned index = 0; index < SLOT_SYMBOLS; index++) begin
      bits[index] = 1'($urandom_range(1, 0));
    end
    return bits;
  endfunction

  function automatic frame_record_t random_record();
    logic [$bits(frame_record_t)+31:0] bits;
    for (int unsigned index = 0; index < $bits(frame_record_t); index += 32) begin
      bits[index+:32] = $urandom;
    end
    return frame_record_t'(bits[$bits(frame_record_t)-1:0]);
  endfunction

  // Posteriors in -127..127 with the sign of the hard decision: full magnitude, small values,
  // values next to a step of every SHIFT, and uniform ones
  function automatic posterior_slot_t posterior_of(slot_bits_t hard);
    posterior_slot_t posterior;
    for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      logic [31:0] roll = $urandom;
      int magnitude;
      unique case (roll[2:0])
        0: magnitude = POST_MAX;
        1, 2: magnitude = int'(roll[7:4]);
        3:
        magnitude = (int'(roll[10:8]) + 1) * 2 ** (int'(roll[13:11]) % (MAX_SOFT_SHIFT + 1)) +
            int'(roll[15:14]) % 3 - 1;
        default: magnitude = int'(roll[22:16]);
      endcase
      if (magnitude > POST_MAX) begin
        magnitude = POST_MAX;
      end
      if (hard[symbol] && magnitude == 0) begin
        magnitude = 1;
      end
      posterior[symbol] = POST_W'(hard[symbol] ? -magnitude : magnitude);
    end
    return posterior;
  endfunction

  // Soft value and reliability of the specification, from the posterior as a signed number
  function automatic int reliability_of(posterior_t posterior, int unsigned shift);
    int value = int'($signed(posterior));
    int level = (value < 0 ? -value : value) / (2 ** shift);
    return level > int'(RELIABILITY_MAX) ? int'(RELIABILITY_MAX) : level;
  endfunction

  // ECC flags of a slot, each set with a chance of one in `odds`
  function automatic ecc_flags_t random_flags(int unsigned odds);
    ecc_flags_t flags;
    flags.corrected = $urandom_range(odds - 1, 0) == 0;
    flags.uncorrectable = $urandom_range(odds - 1, 0) == 0;
    return flags;
  endfunction

  // Empty slots and error markers carry stray flags, which no frame may take
  function automatic chain_slot_t empty_slot();
    chain_slot_t slot;
    slot.tag = '0;
    slot.record_valid = 1'b0;
    slot.record = random_record();
    slot.posterior = posterior_of(random_bits());
    slot.channel = random_bits();
    slot.ecc = random_flags(4);
    return slot;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  initial begin
    int unsigned mode;
    mode = 0;
    forever begin
      repeat ($urandom_range(3000, 500)) @(posedge clk);
      if (modes_running) begin
        mode++;
        ready_percent = back_test::random_ready();
        soft_ready_percent = back_test::random_ready();
        if (mode % 6 == 0) begin
          ready_percent = 0;
          soft_ready_percent = $urandom_range(1, 0) == 0 ? 100 : 70;
        end else if (mode % 3 == 0) begin
          ready_percent = $urandom_range(1, 0) == 0 ? 100 : 70;
          soft_ready_percent = 0;
        end
        stall_percent = $urandom_range(2, 0) == 0 ? 0 : $urandom_range(50, 5);
      end
    end
  end

  initial begin
    string list;
    string path;
    profile_t profile;

    errors = 0;
    cycle = 0;
    idle_cycles = 0;
    latency_checks = 0;
    next_tag = '0;
    modes_running = 1'b0;
    ready_percent = 100;
    soft_ready_percent = 100;
    stall_percent = 0;
    foreach (frame_kinds[kind]) begin
      frame_kinds[kind] = 0;
    end
    foreach (shift_frames[shift]) begin
      shift_frames[shift] = 0;
    end
    soft_saturated = 0;
    soft_zero_ones = 0;
    full_magnitude = 0;
    soft_lead = 0;
    hard_lead = 0;
    chain_shift = '0;
    chain_skipped = '0;
    skipped_frames = 0;
    whole_frames = 0;
    irregular_frames = 0;
    irregular_clean = 0;
    irregular_shortened = 0;
    irregular_no_data = 0;
    mixed_neighbours = 0;
    foreach (ecc_frames[kind]) begin
      ecc_frames[kind] = 0;
    end

    // Profiles: random legal ones for every K, then any given as table files
    for (int kind = 0; kind < KSELS; kind++) begin
      if (ksel_supported(ksel_e'(kind))) begin
        for (int unsigned copy = 0; copy < PROFILES_PER_K; copy++) begin
          profile = back_test::random_profile(
              ksel_e'(kind), copy == 0 ? MAX_MODULUS : $urandom_range(MAX_MODULUS, MIN_MODULUS));
          if (back_test::broken_rule(profile) != 0) begin
            $fatal(1, "random profile breaks rule %0d", back_test::broken_rule(profile));
          end
          profiles.push_back(profile);
        end
        for (int unsigned copy = 0; copy < IRREGULAR_PER_K; copy++) begin
          profile = back_test::irregular_profile(
              ksel_e'(kind), copy == 0 ? MAX_MODULUS : $urandom_range(MAX_MODULUS, MIN_MODULUS));
          profiles.push_back(profile);
        end
      end
    end
    if ($value$plusargs("profiles=%s", list)) begin
      int file;
      file = $fopen(list, "r");
      if (file == 0) begin
        $fatal(1, "cannot open %s", list);
      end
      while ($fgets(
          path, file
      ) > 0) begin
        while (path.len() > 0 && (path[path.len()-1] == "\n" || path[path.len()-1] == "\r")) begin
          path = path.substr(0, path.len() - 2);
        end
        if (path.len() != 0) begin
          if (!back_test::read_profile(path, profile)) begin
            $fatal(1, "%s: disabled or not for this build", path);
          end else if (back_test::broken_rule(profile) != 0) begin
            $fatal(1, "%s breaks rule %0d", path, back_test::broken_rule(profile));
          end
          $display("%s: K = %0d, M = %0d%s", path, columns_of(profile.ksel), profile.modulus,
                   back_test::is_irregular(profile) ? ", irregular" : "");
          profiles.push_back(profile);
        end
      end
      $fclose(file);
    end

    // First run
    rst_n = 1'b0;
    back_test::clear_counts();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    back_test::run_frames(FIRST_FRAMES, 1'b1);
    back_test::check_counts();

    // Reset with beats waiting, soft_out ahead of dec_out and a frame half through the units
    ready_percent = 0;
    soft_ready_percent = 100;
    for (int unsigned frame = 0; frame < 4; frame++) begin
      back_test::add_random_frame();
    end
    while (!dec_out_tvalid || slot_queue.size() == 0 || (SOFT_EN && soft_taken < hard_taken + 2)) begin
      if (slot_queue.size() < QUEUE_LIMIT / 4) begin
        back_test::add_random_frame();
      end
      @(posedge clk);
    end
    rst_n <= 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    back_test::clear_counts();
    ready_percent = 100;
    rst_n <= 1'b1;

    // Second run
    back_test::run_frames(SECOND_FRAMES, 1'b0);
    back_test::check_counts();

    $display("%0d profiles, %0d latency checks, %0d cycles", profiles.size(), latency_checks,
             cycle);
    $display("markers %0d, B unshortened %0d, B = 0 %0d, B up to a beat %0d, whole beats %0d",
             frame_kinds[0], frame_kinds[1], frame_kinds[2], frame_kinds[3], frame_kinds[4]);
    $display("any shortening %0d, more than a beat %0d", frame_kinds[5], frame_kinds[6]);
    $display("frames by SHIFT 0 to 4: %0d %0d %0d %0d %0d", shift_frames[0], shift_frames[1],
             shift_frames[2], shift_frames[3], shift_frames[4]);
    $display("posteriors of 127 or -127 %0d, soft values of 7 or -7 %0d, 0 with a hard one %0d",
             full_magnitude, soft_saturated, soft_zero_ones);
    foreach (shift_frames[shift]) begin
      if (shift_frames[shift] == 0) begin
        fail($sformatf("no frame with SHIFT %0d", shift));
      end
    end
    if (full_magnitude == 0 || soft_saturated == 0 || soft_zero_ones == 0) begin
      fail("no full posterior, no saturated soft value or no zero with a hard one");
    end
    if (SOFT_EN) begin
      $display("largest lead of soft_out %0d beats, of dec_out %0d beats", soft_lead, hard_lead);
      if (soft_lead < longint'(HELD_LEAD) || hard_lead < longint'(HELD_LEAD)) begin
        fail($sformatf("a held stream let the other lead by less than %0d beats", HELD_LEAD));
      end
    end
    $display("frames that a stage skipped %0d, that every stage processed %0d", skipped_frames,
             whole_frames);
    if (skipped_frames == 0 || whole_frames == 0) begin
      fail("no skipped frame or no frame without a skipped stage");
    end
    if (latency_checks == 0) begin
      fail("no tlast beat met the conditions of the latency check");
    end
    back_test::check_irregular_cover();
    $display("frames with no ECC flag %0d, corrected %0d, uncorrectable %0d, both %0d",
             ecc_frames[0], ecc_frames[1], ecc_frames[2], ecc_frames[3]);
    foreach (ecc_frames[kind]) begin
      if (ecc_frames[kind] == 0) begin
        fail($sformatf("no frame with ECC flags %0d", kind));
      end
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
