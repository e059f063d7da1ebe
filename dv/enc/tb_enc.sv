// Encoder unit test: random frames of every profile against the reference model
module tb_enc;
  import hv_pkg::*;

  parameter bit SHORTENING = 1'b1;

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SLOT_W = SLOT_SYMBOLS;
  localparam longint PHASE_TIMEOUT = 400000;

  // Reference model
  import "DPI-C" function void tb_init(
    input int layout,
    input int shortening,
    input longint seed
  );
  import "DPI-C" function int tb_random(input int range);
  import "DPI-C" function int tb_profile_load(input string path);
  import "DPI-C" function int tb_profile_ksel(input int profile);
  import "DPI-C" function int tb_profile_modulus(input int profile);
  import "DPI-C" function int tb_profile_offset(input int profile);
  import "DPI-C" function int tb_profile_delay(
    input int profile,
    input int row,
    input int column
  );
  import "DPI-C" function int tb_profile_rotation(
    input int profile,
    input int row,
    input int column
  );
  import "DPI-C" function int tb_geometry(
    input  int profile,
    input  int length,
    input  int shorten,
    output int user_bits,
    output int capacity
  );
  import "DPI-C" function int tb_frame_new(
    input int profile,
    input int length,
    input int shorten,
    input int mode
  );
  import "DPI-C" function int tb_frame_mode(input int frame);
  import "DPI-C" function int tb_frame_beats(input int frame);
  import "DPI-C" function int tb_frame_beat(
    input int frame,
    input int beat,
    output bit [BEAT_W-1:0] data
  );
  import "DPI-C" function void tb_frame_accepted(
    input int frame,
    input int beat,
    input longint cycle
  );
  import "DPI-C" function longint tb_frame_slot_ready(
    input int frame,
    input int slot
  );
  import "DPI-C" function int tb_frame_check_slot(
    input int frame,
    input int slot,
    input bit [SLOT_W-1:0] data
  );
  import "DPI-C" function int tb_frame_finish(input int frame);
  import "DPI-C" function void tb_frame_drop(input int frame);

  typedef enum int {
    MODE_NORMAL  = 0,
    MODE_EARLY   = 1,
    MODE_MISSING = 2
  } mode_e;

  typedef enum int {
    KIND_VALID,
    KIND_EMPTY,
    KIND_BAD_LENGTH,
    KIND_BAD_SHORTEN,
    KIND_DISABLED
  } kind_e;

  typedef struct {
    descriptor_t descriptor;
    mode_e mode;
  } job_t;

  typedef struct {
    job_t job;
    bit   valid;
    int   profile;
    int   frame;
    int   beats;
  } accepted_t;

  typedef struct {
    int frames;
    int invalid;
    int early;
    int missing;
  } counts_t;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Streams
  logic enc_desc_tvalid;
  logic enc_desc_tready;
  logic [DESC_W-1:0] enc_desc_tdata;
  logic enc_in_tvalid;
  logic enc_in_tready;
  logic [BEAT_W-1:0] enc_in_tdata;
  logic enc_in_tlast;
  logic enc_out_tvalid;
  logic enc_out_tready;
  logic [SLOT_W-1:0] enc_out_tdata;
  logic enc_out_tlast;
  logic [ENC_USER_W-1:0] enc_out_tuser;

  hv_table_if profiles_if ();
  hv_bank_if bank_if ();
  hv_event_if events_if ();

  hv_encoder #(
      .SHORTENING_EN(SHORTENING)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_desc_tvalid(enc_desc_tvalid),
      .enc_desc_tready(enc_desc_tready),
      .enc_desc_tdata (enc_desc_tdata),
      .enc_in_tvalid  (enc_in_tvalid),
      .enc_in_tready  (enc_in_tready),
      .enc_in_tdata   (enc_in_tdata),
      .enc_in_tlast   (enc_in_tlast),
      .enc_out_tvalid (enc_out_tvalid),
      .enc_out_tready (enc_out_tready),
      .enc_out_tdata  (enc_out_tdata),
      .enc_out_tlast  (enc_out_tlast),
      .enc_out_tuser  (enc_out_tuser),
      .profiles       (profiles_if),
      .bank           (bank_if),
      .events         (events_if)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  // Profiles of this build
  int profile_count = 0;
  profile_t compiled_of[$];

  function automatic profile_t compile(input int profile);
    profile_t compiled = '0;
    compiled.ksel = ksel_e'(tb_profile_ksel(profile));
    compiled.offset = OFFSET_W'(tb_profile_offset(profile));
    compiled.modulus = MODULUS_W'(tb_profile_modulus(profile));
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < MAX_COLUMNS; column++) begin
        compiled.delay[row][column] = DELAY_W'(tb_profile_delay(profile, row, column));
        compiled.rotation[row][column] = ROT_W'(tb_profile_rotation(profile, row, column));
      end
    end
    return compiled;
  endfunction

  task automatic load_profiles();
    string list;
    string path;
    int file;
    int index;
    int status;
    if (!$value$plusargs("profiles=%s", list)) $fatal(1, "no +profiles= list");
    file = $fopen(list, "r");
    if (file == 0) $fatal(1, "cannot open %s", list);
    status = $fgets(path, file);
    while (status > 0) begin
      while (path.len() > 0 && (path[path.len()-1] == "\n" || path[path.len()-1] == "\r")) begin
        path = path.substr(0, path.len() - 2);
      end
      if (path.len() > 0) begin
        index = tb_profile_load(path);
        if (index < 0) $fatal(1, "profile %s does not load", path);
        compiled_of.push_back(compile(index));
        profile_count++;
      end
      status = $fgets(path, file);
    end
    $fclose(file);
    if (profile_count == 0) $fatal(1, "no profile in %s", list);
    $display("%0d profiles", profile_count);
  endtask

  function automatic bit is_irregular(input int profile);
    profile_t compiled = compiled_of[profile];
    for (int column = 0; column < int'(columns_of(compiled.ksel)); column++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (!entry_present(compiled.rotation[row][column])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Table banks, rewritten only while no queued or prepared descriptor carries their stamp
  int bank_profile[BANKS][PROFILES];
  bit bank_enabled[BANKS][PROFILES];
  logic [BANK_W-1:0] active = '0;
  bit commits_on = 1'b0;
  int commits = 0;

  assign bank_if.active = active;

  always @(posedge clk) begin
    profiles_if.response_valid <= rst_n && profiles_if.request;
    if (profiles_if.request) begin
      profiles_if.enabled <= bank_enabled[profiles_if.bank][profiles_if.profile];
      profiles_if.compiled <= bank_enabled[profiles_if.bank][profiles_if.profile]
          ? compiled_of[bank_profile[profiles_if.bank][profiles_if.profile]] : '0;
    end
  end

  task automatic commit_bank(input int assignment[PROFILES], input bit enables[PROFILES]);
    logic [BANK_W-1:0] target;
    do @(posedge clk); while (bank_if.in_use[!active]);
    target = !active;
    for (int slot = 0; slot < PROFILES; slot++) begin
      bank_profile[target][slot] <= assignment[slot];
      bank_enabled[target][slot] <= enables[slot];
    end
    @(posedge clk);
    active <= target;
    @(posedge clk);
    commits++;
  endtask

  task automatic commit_random();
    int assignment[PROFILES];
    bit enables[PROFILES];
    bit any = 1'b0;
    for (int slot = 0; slot < PROFILES; slot++) begin
      assignment[slot] = tb_random(profile_count);
      enables[slot] = tb_random(100) < 85;
      any |= enables[slot];
    end
    if (!any) enables[0] = 1'b1;
    commit_bank(assignment, enables);
  endtask

  task automatic commit_single(input int profile);
    int assignment[PROFILES];
    bit enables[PROFILES];
    for (int slot = 0; slot < PROFILES; slot++) begin
      assignment[slot] = profile;
      enables[slot] = 1'b1;
    end
    commit_bank(assignment, enables);
  endtask

  initial begin
    forever begin
      repeat (300 + tb_random(1500)) @(posedge clk);
      if (commits_on) commit_random();
    end
  end

  // Knobs of the current phase
  int desc_rate = 100;
  int in_rate = 100;
  int out_rate = 100;
  bit check_latency = 1'b0;
  bit check_rate = 1'b0;

  // Work queues
  job_t jobs[$];
  accepted_t accepted[$];
  accepted_t expected[$];
  counts_t expected_counts = '{default: 0};
  counts_t seen_counts = '{default: 0};

  // Descriptor source: the stamp, and with it the frame's profile, is known once accepted
  job_t desc_job;

  function automatic accepted_t accept(input job_t job, input logic [BANK_W-1:0] stamp);
    accepted_t item;
    int slot = int'(job.descriptor.profile);
    int profile = bank_profile[stamp][slot];
    int user_bits;
    int capacity;
    int mode;
    item.job = job;
    item.profile = profile;
    item.valid = bank_enabled[stamp][slot] &&
        tb_geometry(profile, int'(job.descriptor.length), int'(job.descriptor.shorten), user_bits,
                    capacity) == 0;
    item.frame = -1;
    if (item.valid) begin
      item.frame = tb_frame_new(profile, int'(job.descriptor.length), int'(job.descriptor.shorten),
                                int'(job.mode));
      item.beats = tb_frame_beats(item.frame);
      expected_counts.frames++;
      mode = tb_frame_mode(item.frame);
      case (mode)
        MODE_EARLY: expected_counts.early++;
        MODE_MISSING: expected_counts.missing++;
        default: ;
      endcase
      expected.push_back(item);
    end else begin
      item.beats = 1 + tb_random(3);
      expected_counts.invalid++;
    end
    return item;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_desc_tvalid <= 1'b0;
    end else begin
      automatic bit free = !enc_desc_tvalid;
      if (enc_desc_tvalid && enc_desc_tready) begin
        accepted.push_back(accept(desc_job, active));
        enc_desc_tvalid <= 1'b0;
        free = 1'b1;
      end
      if (free && jobs.size() > 0 && tb_random(100) < desc_rate) begin
        desc_job = jobs.pop_front();
        enc_desc_tvalid <= 1'b1;
        enc_desc_tdata  <= desc_job.descriptor;
      end
    end
  end

  // Information source, one packet per accepted descriptor in order
  accepted_t packet;
  bit packet_busy = 1'b0;
  int packet_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_in_tvalid <= 1'b0;
      packet_busy = 1'b0;
    end else begin
      automatic bit free = !enc_in_tvalid;
      automatic bit [BEAT_W-1:0] data = '0;
      automatic bit last = 1'b0;
      if (enc_in_tvalid && enc_in_tready) begin
        if (packet.valid) tb_frame_accepted(packet.frame, packet_beat, cycle);
        packet_beat++;
        if (packet_beat == packet.beats) packet_busy = 1'b0;
        enc_in_tvalid <= 1'b0;
        free = 1'b1;
      end
      if (!packet_busy && accepted.size() > 0) begin
        packet = accepted.pop_front();
        packet_busy = 1'b1;
        packet_beat = 0;
      end
      if (packet_busy && free && tb_random(100) < in_rate) begin
        if (packet.valid) begin
          last = tb_frame_beat(packet.frame, packet_beat, data) != 0;
        end else begin
          for (int word = 0; word < BEAT_W / 32; word++) data[word*32+:32] = tb_random(1 << 30);
          last = packet_beat == packet.beats - 1;
        end
        enc_in_tvalid <= 1'b1;
        enc_in_tdata  <= data;
        enc_in_tlast  <= last;
      end
    end
  end

  // Coded slots against the model, with the latency and rate rules where the output is free
  int out_slot = 0;
  longint last_valid = -100;

  // Irregular frames, and frames whose first slot directly follows the last slot of a frame of the
  // other kind and another memory
  int irregular_frames = 0;
  int irregular_shortened = 0;
  int irregular_no_data = 0;
  int mixed_neighbours = 0;
  int previous_profile = -1;
  bit rate_started = 1'b0;
  longint rate_first = 0;
  longint rate_slots = 0;
  longint latency_slots = 0;
  int longest = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_out_tready <= 1'b0;
      out_slot = 0;
    end else begin
      if (enc_out_tvalid && enc_out_tready) begin
        if (expected.size() == 0) begin
          fail("coded slot without an expected frame");
        end else begin
          automatic accepted_t head = expected[0];
          automatic int length = int'(head.job.descriptor.length);
          automatic longint ready;
          automatic longint due;
          if (tb_frame_check_slot(head.frame, out_slot, enc_out_tdata) != 0) begin
            fail($sformatf(
                 "slot %0d of tag %h differs from the model", out_slot, head.job.descriptor.tag));
          end
          if (out_slot == 0) begin
            if (previous_profile >= 0 && cycle == last_valid + 1 && is_irregular(
                    head.profile
                ) != is_irregular(
                    previous_profile
                ) && memory_of(
                    head.profile
                ) != memory_of(
                    previous_profile
                )) begin
              mixed_neighbours++;
            end
          end
          if (enc_out_tuser != head.job.descriptor.tag) begin
            fail($sformatf("tuser %h, expected tag %h", enc_out_tuser, head.job.descriptor.tag));
          end
          if (enc_out_tlast != (out_slot == length - 1)) begin
            fail($sformatf("tlast %b on slot %0d of %0d", enc_out_tlast, out_slot, length));
          end
          if (check_latency) begin
            latency_slots++;
            ready = tb_frame_slot_ready(head.frame, out_slot);
            due   = last_valid + 1;
            if (ready >= 0 && ready + longint'(ENCODER_LATENCY) > due)
              due = ready + longint'(ENCODER_LATENCY);
            if (cycle != due) begin
              fail($sformatf(
                   "slot %0d of tag %h valid in cycle %0d, expected %0d (info %0d)",
                   out_slot,
                   head.job.descriptor.tag,
                   cycle,
                   due,
                   ready
                   ));
            end
          end
          if (check_rate) begin
            if (rate_started && cycle != last_valid + 1) begin
              fail($sformatf(
                   "gap of %0d cycles before slot %0d of tag %h",
                   cycle - last_valid - 1,
                   out_slot,
                   head.job.descriptor.tag
                   ));
            end
            if (!rate_started) rate_first = cycle;
            rate_started = 1'b1;
            rate_slots++;
          end
          last_valid = cycle;
          out_slot++;
          if (out_slot == length) begin
            automatic int weight = tb_frame_finish(head.frame);
            if (weight != 0) begin
              fail($sformatf(
                   "frame of tag %h has syndrome weight %0d", head.job.descriptor.tag, weight));
            end
            if (is_irregular(head.profile)) begin
              automatic int user_bits;
              automatic int capacity;
              void'(tb_geometry(
                  head.profile, length, int'(head.job.descriptor.shorten), user_bits, capacity
              ));
              irregular_frames++;
              irregular_shortened += int'(head.job.descriptor.shorten != 0 && user_bits != 0);
              irregular_no_data += int'(length <= memory_of(head.profile));
            end
            previous_profile = head.profile;
            if (length > longest) longest = length;
            void'(expected.pop_front());
            out_slot = 0;
          end
        end
      end
      enc_out_tready <= tb_random(100) < out_rate;
    end
  end

  // Events
  always @(posedge clk) begin
    if (rst_n) begin
      seen_counts.frames += int'(events_if.events.enc_frame);
      seen_counts.invalid += int'(events_if.events.enc_desc_invalid);
      seen_counts.early += int'(events_if.events.enc_tlast_early);
      seen_counts.missing += int'(events_if.events.enc_tlast_missing);
      if (events_if.events.dec_frame || events_if.events.dec_uncorrectable
          || events_if.events.dec_desc_invalid || events_if.events.dec_tlast_early
          || events_if.events.dec_tlast_missing || events_if.corrected_ones != '0
          || events_if.corrected_zeros != '0) begin
        fail("decoder event from the encoder");
      end
    end
  end

  // Descriptors
  function automatic int memory_of(input int profile);
    return tb_profile_modulus(profile) - 1;
  endfunction

  function automatic int pick_length(input int profile);
    int draw = tb_random(100);
    if (draw < 75) return 32 + tb_random(memory_of(profile) + 60);
    if (draw < 97) return 32 + tb_random(400);
    return 32 + tb_random(1200);
  endfunction

  function automatic int pick_shorten(input int capacity);
    int draw = tb_random(100);
    // Without shortening a nonzero S makes the descriptor invalid
    if (!SHORTENING) return draw < 85 ? 0 : tb_random(capacity + 1);
    if (draw < 50 || capacity == 0) return 0;
    if (draw < 80) return tb_random(capacity + 1);
    return capacity - tb_random((capacity < 300 ? capacity : 300) + 1);
  endfunction

  function automatic mode_e pick_mode();
    int draw = tb_random(100);
    if (draw < 70) return MODE_NORMAL;
    if (draw < 85) return MODE_EARLY;
    return MODE_MISSING;
  endfunction

  // A slot of the active bank that is enabled, or not, if there is one
  function automatic int pick_slot(input bit enabled);
    int start = tb_random(PROFILES);
    for (int step = 0; step < PROFILES; step++) begin
      int slot = (start + step) % PROFILES;
      if (bank_enabled[active][slot] == enabled) return slot;
    end
    return -1;
  endfunction

  function automatic job_t make_job(input kind_e kind, input int length_override);
    job_t job;
    int   slot = pick_slot(1'b1);
    int   profile;
    int   length;
    int   shorten = 0;
    int   user_bits;
    int   capacity;
    if (slot < 0) slot = 0;
    profile  = bank_profile[active][slot];
    length   = length_override > 0 ? length_override : pick_length(profile);
    job.mode = pick_mode();
    case (kind)
      KIND_EMPTY: begin
        if (memory_of(profile) >= MIN_FRAME) begin
          length = MIN_FRAME + tb_random(memory_of(profile) - MIN_FRAME + 1);
        end else begin
          void'(tb_geometry(profile, length, 0, user_bits, capacity));
          shorten = capacity;
        end
        if (job.mode == MODE_EARLY) job.mode = MODE_NORMAL;
      end
      KIND_BAD_LENGTH: begin
        length = tb_random(2) == 0 ? tb_random(MIN_FRAME) : MAX_FRAME + 1 + tb_random(2000);
      end
      KIND_BAD_SHORTEN: begin
        void'(tb_geometry(profile, length, 0, user_bits, capacity));
        shorten = capacity + 1 + tb_random(1000);
      end
      KIND_DISABLED: begin
        slot = pick_slot(1'b0);
        if (slot < 0) begin
          slot   = 0;
          length = MAX_FRAME + 1;
        end
      end
      default: begin
        int whole_slots;
        void'(tb_geometry(profile, length, 0, user_bits, capacity));
        shorten = pick_shorten(capacity);
        // Information of exactly one or two slots ends the walk on a slot boundary
        whole_slots = int'(info_bits_of(ksel_e'(tb_profile_ksel(profile)))) * (1 + tb_random(2));
        if (SHORTENING && tb_random(100) < 8 && capacity >= whole_slots) begin
          shorten = capacity - whole_slots;
        end
      end
    endcase
    job.descriptor = '0;
    job.descriptor.tag = TAG_W'(tb_random(1 << TAG_W));
    job.descriptor.profile = PROFILE_W'(slot);
    job.descriptor.reserved = 13'(tb_random(1 << 13));
    job.descriptor.length = FRAME_LEN_W'(length);
    job.descriptor.shorten = SHORTEN_W'(shorten);
    return job;
  endfunction

  function automatic kind_e pick_kind();
    int draw = tb_random(100);
    if (draw < 74) return KIND_VALID;
    if (draw < 84) return KIND_EMPTY;
    if (draw < 89) return KIND_BAD_LENGTH;
    if (draw < 94) return KIND_BAD_SHORTEN;
    return KIND_DISABLED;
  endfunction

  function automatic job_t frame_job(input int slot, input int length, input int shorten);
    job_t job;
    job.mode = MODE_NORMAL;
    job.descriptor = '0;
    job.descriptor.tag = TAG_W'(tb_random(1 << TAG_W));
    job.descriptor.profile = PROFILE_W'(slot);
    job.descriptor.length = FRAME_LEN_W'(length);
    job.descriptor.shorten = SHORTEN_W'(shorten);
    return job;
  endfunction

  function automatic int data_length(input int profile);
    int length = memory_of(profile) + 1 + tb_random(40);
    return length < MIN_FRAME ? MIN_FRAME : length;
  endfunction

  // Every irregular profile between two frames of a regular one of another memory, queued together:
  // a shortened frame and, where m_s allows it, one with N <= m_s
  task automatic irregular_mix();
    int assignment[PROFILES];
    bit enables[PROFILES];
    for (int profile = 0; profile < profile_count; profile++) begin
      int partners[$];
      int partner;
      int length;
      int shorten = 0;
      int user_bits;
      int capacity;
      if (!is_irregular(profile)) continue;
      for (int other = 0; other < profile_count; other++) begin
        if (!is_irregular(other) && memory_of(other) != memory_of(profile))
          partners.push_back(other);
      end
      if (partners.size() == 0) begin
        fail($sformatf("no regular profile with a memory other than %0d", memory_of(profile)));
        continue;
      end
      partner = partners[tb_random(partners.size())];
      for (int slot = 0; slot < PROFILES; slot++) begin
        assignment[slot] = tb_random(profile_count);
        enables[slot] = 1'b1;
      end
      assignment[0] = partner;
      assignment[1] = profile;
      commit_bank(assignment, enables);

      jobs.push_back(frame_job(0, data_length(partner), 0));
      length = data_length(profile);
      void'(tb_geometry(profile, length, 0, user_bits, capacity));
      if (SHORTENING) shorten = 1 + tb_random(capacity - 1);
      jobs.push_back(frame_job(1, length, shorten));
      if (memory_of(profile) >= MIN_FRAME) begin
        jobs.push_back(frame_job(1, MIN_FRAME + tb_random(memory_of(profile) - MIN_FRAME + 1), 0));
      end
      jobs.push_back(frame_job(0, data_length(partner), 0));
      wait_idle($sformatf("irregular mix, profile %0d", profile));
    end
  endtask

  // Sequence helpers
  task automatic wait_idle(input string phase);
    longint start = cycle;
    while (jobs.size() > 0 || accepted.size() > 0 || expected.size() > 0 || packet_busy
        || enc_desc_tvalid || enc_in_tvalid) begin
      @(posedge clk);
      if (cycle - start > PHASE_TIMEOUT) begin
        $fatal(1, "%s: no progress, %0d jobs, %0d packets, %0d frames left", phase, jobs.size(),
               accepted.size(), expected.size());
      end
    end
    repeat (20) @(posedge clk);
    if (seen_counts != expected_counts) begin
      fail($sformatf(
           "%s: events frames %0d invalid %0d early %0d missing %0d, expected %0d %0d %0d %0d",
           phase,
           seen_counts.frames,
           seen_counts.invalid,
           seen_counts.early,
           seen_counts.missing,
           expected_counts.frames,
           expected_counts.invalid,
           expected_counts.early,
           expected_counts.missing
           ));
    end
    $display("%0d: %s done, %0d frames, %0d invalid, %0d early, %0d missing", cycle, phase,
             seen_counts.frames, seen_counts.invalid, seen_counts.early, seen_counts.missing);
    seen_counts = '{default: 0};
    expected_counts = '{default: 0};
  endtask

  task automatic set_rates(input int desc, input int in, input int out);
    desc_rate = desc;
    in_rate   = in;
    out_rate  = out;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    previous_profile = -1;
    @(posedge clk);
    foreach (expected[index]) tb_frame_drop(expected[index].frame);
    jobs.delete();
    accepted.delete();
    expected.delete();
    repeat (cycles) @(posedge clk);
    seen_counts = '{default: 0};
    expected_counts = '{default: 0};
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_irregular_cover();
    int irregular_profiles = 0;
    bit long_memory = 1'b0;
    for (int profile = 0; profile < profile_count; profile++) begin
      if (is_irregular(profile)) begin
        irregular_profiles++;
        long_memory |= memory_of(profile) >= MIN_FRAME;
      end
    end
    $display("%0d irregular profiles, %0d irregular frames, %0d shortened, %0d with N <= m_s",
             irregular_profiles, irregular_frames, irregular_shortened, irregular_no_data);
    $display("%0d frames right after one of the other kind and another memory", mixed_neighbours);
    if (irregular_profiles == 0 || irregular_frames == 0 || mixed_neighbours == 0 ||
        (SHORTENING && irregular_shortened == 0) || (long_memory && irregular_no_data == 0)) begin
      fail("an irregular frame kind was not encoded");
    end
  endtask

  // Test sequence
  int frames_random;
  longint seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_random)) frames_random = 120;
`ifdef HV_LAYOUT
    tb_init(1, int'(SHORTENING), seed);
`else
    tb_init(0, int'(SHORTENING), seed);
`endif
    $display("shortening %0d", SHORTENING);
    load_profiles();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int slot = 0; slot < PROFILES; slot++) begin
        bank_profile[bank][slot] = slot % profile_count;
        bank_enabled[bank][slot] = 1'b1;
      end
    end
    enc_desc_tdata = '0;
    enc_in_tdata   = '0;
    enc_in_tlast   = 1'b0;
    apply_reset(4);

    // One slot per cycle and the latency rule, with every stream free
    set_rates(100, 100, 100);
    for (int profile = 0; profile < profile_count; profile++) begin
      commit_single(profile);
      check_latency = 1'b1;
      check_rate = 1'b1;
      rate_started = 1'b0;
      rate_slots = 0;
      for (int frame = 0; frame < 4; frame++) begin
        automatic job_t job = make_job(KIND_VALID, 0);
        job.mode = MODE_NORMAL;
        jobs.push_back(job);
      end
      wait_idle($sformatf("rate, profile %0d", profile));
      $display("profile %0d: %0d slots in %0d cycles", profile, rate_slots,
               last_valid - rate_first + 1);
      check_rate = 1'b0;
    end

    // Irregular frames between regular ones, under the latency rule
    check_latency = 1'b1;
    irregular_mix();

    // Latency rule with the output free, every kind of frame and a random input
    set_rates(100, 40 + tb_random(61), 100);
    for (int frame = 0; frame < frames_random / 2; frame++) begin
      jobs.push_back(make_job(pick_kind(), 0));
      if (frame == frames_random / 4 && $test$plusargs("long")) begin
        jobs.push_back(make_job(KIND_VALID, MAX_FRAME));
      end
    end
    wait_idle("latency");
    check_latency = 1'b0;

    // Random backpressure everywhere and banks changing under the queued descriptors
    commits_on = 1'b1;
    set_rates(20 + tb_random(81), 20 + tb_random(81), 20 + tb_random(81));
    for (int frame = 0; frame < frames_random; frame++) begin
      jobs.push_back(make_job(pick_kind(), 0));
    end
    wait_idle("random");
    commits_on = 1'b0;

    // Reset with frames in flight, then frames after it
    set_rates(100, 80, 70);
    for (int frame = 0; frame < 12; frame++) jobs.push_back(make_job(pick_kind(), 0));
    repeat (150 + tb_random(300)) @(posedge clk);
    apply_reset(1 + tb_random(4));
    set_rates(100, 100, 100);
    check_latency = 1'b1;
    for (int frame = 0; frame < 10; frame++) jobs.push_back(make_job(pick_kind(), 0));
    wait_idle("after reset");

    $display("%0d commits, latency checked on %0d slots, longest frame %0d slots", commits,
             latency_slots, longest);
    check_irregular_cover();
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
