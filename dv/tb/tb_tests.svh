// Test sequences, selected by +test=NAME
class tb_tests;
  protected virtual tb_fec_if bus;
  protected tb_random random;
  tb_env env;
  string name;
  int frames;
  int longest;
  int reset_cycles;
  protected bit stop_generators;

  // Options of the block, set by tb_top from its parameters
  bit has_encoder = 1'b1;
  bit has_statistics = 1'b1;
  bit has_shortening = 1'b1;
  bit has_soft = 1'b1;
  bit has_ecc = 1'b1;

  function new(virtual tb_fec_if bus);
    this.bus = bus;
  endfunction

  task run();
    longint unsigned seed;
    string profiles;
    bit known;
    seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "";
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("profiles=%s", profiles)) profiles = "";
    if (!$value$plusargs("frames=%d", frames)) frames = 0;
    if (!$value$plusargs("longest=%d", longest)) longest = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    $display("test %s, seed %0d", name, seed);

    env = new(bus, seed);
    env.shared.has_encoder = has_encoder;
    env.shared.has_statistics = has_statistics;
    env.shared.has_shortening = has_shortening;
    env.shared.has_soft = has_soft;
    env.shared.has_ecc = has_ecc;
    $display("options: encoder %0b, statistics %0b, shortening %0b, soft output %0b, ECC %0b",
             has_encoder, has_statistics, has_shortening, has_soft, has_ecc);
    if (longest >= 200) env.longest_frame = longest;
    random = env.random.split();
    if (!env.load_images(profiles)) begin
      env.report();
      return;
    end
    env.start(reset_cycles);

    case (name)
      "registers": test_registers();
      "loopback": test_loopback();
      "random": test_random();
      "errors": test_errors();
      "commit": test_commit();
      "reset": test_reset();
      "corner": test_corner();
      "latency": latency_rounds(tb_scoreboard::LATENCY_CONTINUOUS);
      "latency_gaps": latency_rounds(tb_scoreboard::LATENCY_GAPS);
      "throughput": test_throughput();
      "gate": test_gate();
      "xstart": test_xstart();
      "back_to_back": test_back_to_back();
      "soft_backpressure": test_soft_backpressure();
      "soft_delay": test_soft_delay();
      "soft_hold": test_soft_hold();
      "soft_reset": test_soft_reset();
      default: begin
        run_more(name, known);
        if (!known) begin
          env.shared.error($sformatf("unknown test '%s'", name));
          env.report();
          return;
        end
      end
    endcase
    env.finish();
  endtask

  // Tests of a derived class
  virtual task run_more(string test, output bit known);
    known = 1'b0;
  endtask

  // Helpers

  function void all_stalls(int unsigned percent, int unsigned longest);
    env.dec_desc.stall.set(percent, longest);
    env.enc_desc.stall.set(percent, longest);
    env.llr.stall.set(percent, longest);
    env.info.stall.set(percent, longest);
    env.dec_out.stall.set(percent, longest);
    env.enc_out.stall.set(percent, longest);
    env.soft_out.stall.set(percent, longest);
  endfunction

  // Each stream end gets its own stall rate, up to percent
  function void random_stalls(int unsigned percent, int unsigned longest);
    env.dec_desc.stall.set(random.below(percent + 1), random.between(1, longest));
    env.enc_desc.stall.set(random.below(percent + 1), random.between(1, longest));
    env.llr.stall.set(random.below(percent + 1), random.between(1, longest));
    env.info.stall.set(random.below(percent + 1), random.between(1, longest));
    env.dec_out.stall.set(random.below(percent + 1), random.between(1, longest));
    env.enc_out.stall.set(random.below(percent + 1), random.between(1, longest));
    env.soft_out.stall.set(random.below(percent + 1), random.between(1, longest));
  endfunction

  task wait_queue_below(int limit);
    while (env.llr.waiting() >= limit || env.info.waiting() >= limit) env.cycles(1);
  endtask

  // Waits until the decoder has not advanced for quiet cycles in a row, or limit cycles in all
  task wait_decoder_stopped(int unsigned quiet, longint unsigned limit);
    longint unsigned start = bus.cycle;
    longint unsigned low;
    int unsigned still = 0;
    while (still < quiet && bus.cycle - start < limit) begin
      low = bus.advance_low;
      env.cycles(1);
      if (bus.advance_low != low) still++;
      else still = 0;
    end
  endtask

  task decoder_generator(int count, int error_percent);
    tb_dec_job job;
    int made = 0;
    while (made < count && !stop_generators) begin
      wait_queue_below(4);
      job = env.random_dec(env.random_size(), error_percent);
      if (job == null) begin
        env.cycles(8);
        continue;
      end
      env.submit_dec(job);
      made++;
      env.cycles(random.below(200));
    end
  endtask

  task encoder_generator(int count, int error_percent);
    tb_enc_job job;
    int made = 0;
    while (made < count && !stop_generators) begin
      wait_queue_below(4);
      job = env.random_enc(env.random_size(), error_percent);
      if (job == null) begin
        env.cycles(8);
        continue;
      end
      env.submit_enc(job);
      made++;
      env.cycles(random.below(200));
    end
  endtask

  // New table entries: each enabled entry keeps its image, gets another one, a copy with another
  // offset or a copy with another SHIFT; disabled entries stay disabled
  function void rewrite_entries(output int entries[PROFILES]);
    int bank = env.shared.active_bank;
    int image;
    int choice;
    int shift;
    for (int p = 0; p < PROFILES; p++) begin
      image = env.committed_image[bank][p];
      entries[p] = image;
      choice = random.below(4);
      if (image < 0 || choice == 0) continue;
      if (choice == 1) begin
        entries[p] = env.usable[random.below(env.usable.size())];
      end else if (choice == 2) begin
        if (tb_image_reoffset(image) >= 0) entries[p] = tb_images() - 1;
      end else begin
        shift = (env.image_shift(image) + random.between(1, SOFT_SHIFTS - 1)) % SOFT_SHIFTS;
        entries[p] = tb_image_reshift(image, shift);
      end
    end
  endfunction

  function int enabled_profile(int skip = -1);
    int choices[$];
    for (int p = 0; p < PROFILES; p++) begin
      if (p != skip && tb_profile_enabled(env.shared.active_bank, p) != 0) choices.push_back(p);
    end
    return choices.size() == 0 ? -1 : choices[random.below(choices.size())];
  endfunction

  function tb_dec_job good_dec(int profile = -1, size_e size = SIZE_BEATS);
    int length;
    int shorten;
    real ebn0;
    channel_e channel;
    if (profile < 0) profile = enabled_profile();
    env.frame_size(profile, size, length, shorten);
    channel = env.random_channel(ebn0);
    return env.make_dec(profile, length, shorten, channel, ebn0, SHAPE_NORMAL, 0);
  endfunction

  function tb_enc_job good_enc(int profile = -1, size_e size = SIZE_BEATS);
    int length;
    int shorten;
    if (profile < 0) profile = enabled_profile();
    env.frame_size(profile, size, length, shorten);
    return env.make_enc(profile, length, shorten, SHAPE_NORMAL, 0);
  endfunction

  function int needed_beats(int profile, int length, int shorten);
    int bits = tb_frame_bits(env.shared.active_bank, profile, length, shorten);
    return bits <= 0 ? 1 : (bits + BEAT_W - 1) / BEAT_W;
  endfunction

  // Registers

  task test_registers();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] enable_reset;
    logic [3:0] strobe;
    int entries[PROFILES];
    logic [APB_ADDR_W-1:0] unmapped[$] = '{
        12'h018,
        12'h01C,
        12'h050,
        12'h05C,
        12'h070,
        12'h100,
        12'h7FC
    };

    // Reset values
    enable_reset = env.irq_enable_reset();
    env.check_register(ADDR_ID, ID_VALUE, "ID");
    env.check_register(ADDR_BUILD, env.build_value(), "BUILD");
    env.check_register(ADDR_BUILD, 32'h1 << BUILD_ABSENT_ENTRIES, "BUILD absent entries",
                       32'h1 << BUILD_ABSENT_ENTRIES);
    env.check_register(ADDR_BUILD, 32'h1 << BUILD_GATING, "BUILD stage gating",
                       32'h1 << BUILD_GATING);
    env.check_register(ADDR_CTRL, '0, "CTRL");
    env.check_register(ADDR_STATUS, '0, "STATUS");
    env.check_register(ADDR_IRQ_STATUS, '0, "IRQ_STATUS");
    env.check_register(ADDR_IRQ_ENABLE, enable_reset, "IRQ_ENABLE");
    for (int n = 0; n < COUNTERS; n++) env.check_counter(n, '0);
    env.check_ecc_registers();
    if (env.shared.has_ecc) env.check_register(ADDR_ECC_INJECT, '0, "ECC_INJECT");

    // Unmapped addresses
    foreach (unmapped[n]) begin
      env.read_register(unmapped[n], data, 1'b1);
      if (data !== '0)
        env.shared.error($sformatf("read of unmapped 0x%03h returned 0x%08h", unmapped[n], data));
      env.write_register(unmapped[n], APB_DATA_W'(random.next()), 4'hf, 1'b1);
    end

    // Read-only registers ignore writes
    env.write_register(ADDR_ID, '0);
    env.write_register(ADDR_BUILD, '0);
    env.write_register(ADDR_STATUS, '1);
    env.write_register(ADDR_COUNTERS, '1, 4'hf, !env.shared.has_statistics);
    env.write_register(APB_ADDR_W'(ADDR_COUNTERS + 4 * COUNT_STAGES_SKIPPED), '1, 4'hf,
                       !env.shared.has_statistics);
    env.write_register(ADDR_ECC_CORRECTED, '1);
    env.write_register(ADDR_ECC_UNCORRECT, '1);
    env.write_register(ADDR_ECC_CAPTURE, '1);
    env.check_register(ADDR_ID, ID_VALUE, "ID after a write");
    env.check_register(ADDR_BUILD, env.build_value(), "BUILD after a write");
    env.check_register(ADDR_STATUS, '0, "STATUS after a write");
    env.check_counter(COUNT_DEC_FRAMES, '0);
    env.check_counter(COUNT_STAGES_SKIPPED, '0);
    env.check_ecc_registers();

    // IRQ_ENABLE byte strobes; without ECC, sources 9 to 11 do not exist and read 0
    env.write_register(ADDR_IRQ_ENABLE, 32'h0000_00FF, 4'b0001);
    env.check_register(ADDR_IRQ_ENABLE, enable_reset | 32'hFF, "IRQ_ENABLE, low byte written");
    env.write_register(ADDR_IRQ_ENABLE, 32'h0000_0000, 4'b0010);
    env.check_register(ADDR_IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE, second byte written");
    env.write_register(ADDR_IRQ_ENABLE, 32'h0000_0FFF);
    env.check_register(ADDR_IRQ_ENABLE, env.irq_sources(), "IRQ_ENABLE, every source enabled",
                       32'h0000_0FFF);
    env.write_register(ADDR_IRQ_ENABLE, enable_reset);
    env.check_register(ADDR_IRQ_ENABLE, enable_reset, "IRQ_ENABLE restored");

    ecc_registers();

    // The active bank refuses writes
    value = APB_DATA_W'(random.next());
    env.write_register(env.table_address(0, random.below(PROFILES), random.below(PROFILE_WORDS)),
                       value, 4'hf, 1'b1);

    // Table words read back as written, with byte strobes
    for (int n = 0; n < 40; n++) begin
      int profile = random.below(PROFILES);
      int word = n < 8 ? PROFILE_WORDS - 1 : random.below(PROFILE_WORDS);
      value = APB_DATA_W'(random.next());
      env.write_register(env.table_address(1, profile, word), value);
      tb_table_write(1, profile, word, value, 'hf);
      value  = APB_DATA_W'(random.next());
      strobe = 4'(random.next());
      env.write_register(env.table_address(1, profile, word), value, strobe);
      tb_table_write(1, profile, word, value, int'(strobe));
      env.check_register(env.table_address(1, profile, word), tb_table_word(1, profile, word),
                         "table word after a strobed write");
    end

    // Address bits 1:0 of a table word are ignored
    for (int n = 0; n < 4; n++) begin
      int profile = random.below(PROFILES);
      int word = random.below(PROFILE_WORDS);
      value = APB_DATA_W'(random.next());
      env.write_register(env.table_address(1, profile, word) | APB_ADDR_W'(random.between(1, 3)),
                         value);
      tb_table_write(1, profile, word, value, 'hf);
      env.check_register(env.table_address(1, profile, word), value,
                         "table word written at an unaligned address");
    end

    // A commit with every profile disabled succeeds
    foreach (entries[p]) entries[p] = -1;
    env.load_bank(entries);
    env.commit();

    // irq follows IRQ_ENABLE
    env.check_register(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE, "IRQ_STATUS after a commit");
    if (bus.irq !== 1'b0) env.shared.error("irq high for a disabled source");
    env.write_register(ADDR_IRQ_ENABLE, enable_reset | (32'h1 << IRQ_COMMIT_DONE));
    env.irq_enable = enable_reset | (32'h1 << IRQ_COMMIT_DONE);
    env.cycles(2);
    if (bus.irq !== 1'b1) env.shared.error("irq low for an enabled source");
    env.check_counters();

    // Counters, then CLEAR_COUNTERS; every descriptor is invalid with no profile enabled
    for (int n = 0; n < 2; n++) env.submit_dec(invalid_dec());
    for (int n = 0; n < 3; n++)
      env.submit_enc(env.make_enc(random.below(PROFILES), 64, 0, SHAPE_ANY, 1 + n));
    env.drain();
    env.check_counters();
    for (int n = 0; n < 2; n++) env.submit_dec(invalid_dec());
    env.drain();
    env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
    env.check_register(ADDR_CTRL, '0, "CTRL after CLEAR_COUNTERS");
    foreach (env.board.counters[n]) env.board.counters[n] = 0;
    env.check_counters();
  endtask

  // ECC_INJECT reads back its fields and refuses a place that does not exist or a write while
  // armed; reset clears an injection not yet applied. Without ECC the four registers read zero
  // and ignore writes without error.
  task ecc_registers();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] kept;
    int memory;
    if (!env.shared.has_ecc) begin
      for (int n = 0; n < 4; n++) begin
        value = APB_DATA_W'(random.next()) | 32'h1;
        env.write_register(APB_ADDR_W'(ADDR_ECC_CORRECTED + 4 * n), value);
      end
      env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
      env.check_register(ADDR_CTRL, '0, "CTRL after CLEAR_ECC_CAPTURE");
      env.check_ecc_registers();
      env.check_register(ADDR_STATUS, '0, "STATUS without ECC");
      return;
    end

    // Fields as written, with ARM clear
    for (int n = 0; n < 8; n++) begin
      value = inject_value(
          n % 3,
          random.below(
              ECC_STAGES
          ),
          -1,
          random.below(
              64
          ),
          random.below(
              64
          ),
          random.chance(
              50
          ),
          1'b0
      );
      env.write_register(ADDR_ECC_INJECT, value);
      env.check_register(ADDR_ECC_INJECT, value, "ECC_INJECT read back", INJECT_FIELDS);
    end
    kept = value;
    value = inject_value(
        MEMORY_CONTROL,
        random.below(
            ECC_STAGES
        ),
        0,
        random.below(
            64
        ),
        random.below(
            64
        ),
        random.chance(
            50
        ),
        1'b0
    );
    env.write_register(ADDR_ECC_INJECT, value, 4'b1110);
    kept = {value[31:8], kept[7:0]};
    env.check_register(ADDR_ECC_INJECT, kept, "ECC_INJECT after a write of bytes 1 to 3",
                       INJECT_FIELDS);

    // Refused places, armed or not
    for (int n = 0; n < 12; n++) begin
      memory = random.below(3);
      value = inject_value(
          memory,
          random.below(
              ECC_STAGES
          ),
          -1,
          random.below(
              64
          ),
          random.below(
              64
          ),
          random.chance(
              50
          ),
          random.chance(
              50)
      );
      case (n % 4)
        0: value[INJECT_STAGE+:4] = 4'(random.between(ECC_STAGES, 15));
        1: value[INJECT_MEMORY+:2] = 2'd3;
        default: value[INJECT_BANK+:8] = 8'(random.between(ecc_banks(memory), 255));
      endcase
      env.write_register(ADDR_ECC_INJECT, value, 4'hf, 1'b1);
      env.check_register(ADDR_ECC_INJECT, kept, "ECC_INJECT after a refused write", INJECT_FIELDS);
    end
    env.check_register(ADDR_CTRL, '0, "CTRL");

    // Armed with no frame to take it: bits beyond every window word flip nothing, and the
    // injection waits. Every write is refused while ARM reads 1.
    value =
        inject_value(MEMORY_WINDOW, random.below(ECC_STAGES), -1, 63, 63, random.chance(50), 1'b1);
    env.write_register(ADDR_ECC_INJECT, value);
    env.check_register(ADDR_ECC_INJECT, value, "ECC_INJECT armed", INJECT_FIELDS);
    env.cycles(200);
    env.check_register(ADDR_ECC_INJECT, value, "ECC_INJECT armed with no frame", INJECT_FIELDS);
    env.write_register(ADDR_ECC_INJECT, value & ~32'h1, 4'hf, 1'b1);
    env.write_register(ADDR_ECC_INJECT, inject_value(MEMORY_RECORD, 0, 0, 0, 0, 1'b0, 1'b1), 4'hf,
                       1'b1);
    env.check_register(ADDR_ECC_INJECT, value, "ECC_INJECT after writes while armed",
                       INJECT_FIELDS);
    env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
    env.check_register(ADDR_CTRL, '0, "CTRL after CLEAR_ECC_CAPTURE");
    env.check_ecc_registers();

    // Reset clears it
    env.reset(random.between(1, 12), 1'b0);
    env.check_register(ADDR_ECC_INJECT, '0, "ECC_INJECT after reset");
    env.check_ecc_registers();
    env.check_register(ADDR_STATUS, '0, "STATUS after reset");
  endtask

  // Window memory ECC places: window banks, record codewords and the one control codeword
  function int ecc_banks(int memory);
    case (memory)
      MEMORY_WINDOW: return ECC_WINDOW_BANKS;
      MEMORY_RECORD: return ECC_RECORD_WORDS;
      default: return 1;
    endcase
  endfunction

  // ECC_INJECT of a place; bank -1 draws one
  function logic [APB_DATA_W-1:0] inject_value(int memory, int stage, int bank, int bit0, int bit1,
                                               bit double_flip, bit arm);
    logic [APB_DATA_W-1:0] value = '0;
    if (bank < 0) bank = random.below(ecc_banks(memory));
    value[INJECT_ARM] = arm;
    value[INJECT_DOUBLE] = double_flip;
    value[INJECT_MEMORY+:2] = 2'(memory);
    value[INJECT_STAGE+:4] = 4'(stage);
    value[INJECT_BANK+:8] = 8'(bank);
    value[INJECT_BIT0+:6] = 6'(bit0);
    value[INJECT_BIT1+:6] = 6'(bit1);
    return value;
  endfunction

  // With no profile enabled every descriptor is invalid
  function tb_dec_job invalid_dec();
    int profile = random.below(PROFILES);
    int length = random.between(MIN_FRAME, 100);
    int slots = random.between(1, 4);
    return env.make_dec(profile, length, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, slots);
  endfunction

  // Loopback: encoder output through the demapper model into the decoder

  task test_loopback();
    tb_enc_job job;
    if (frames == 0) frames = 24;
    env.setup_tables(PROFILES);
    all_stalls(15, 6);
    env.board.loopback_enabled = 1'b1;
    for (int n = 0; n < frames; n++) begin
      wait_queue_below(3);
      job = env.random_enc(env.random_size());
      env.submit_enc(job);
    end
    env.drain();
  endtask

  // Random traffic with stalls on every stream

  task test_random();
    int entries[PROFILES];
    if (frames == 0) frames = 30;
    if (env.irregular.size() == 0) env.shared.error("no irregular profile image for this build");
    env.choose_mixed_entries(PROFILES - 1, entries);
    env.load_bank(entries);
    env.commit();
    random_stalls(40, 12);
    stop_generators = 1'b0;
    fork
      begin
        fork
          decoder_generator(frames, 8);
          encoder_generator(frames, 8);
        join
        stop_generators = 1'b1;
      end
      begin
        while (!stop_generators) begin
          for (int n = random.between(1000, 3000); n > 0 && !stop_generators; n--) env.cycles(1);
          random_stalls(40, 12);
        end
      end
    join
    env.drain();
    irregular_back_to_back();
    irregular_noiseless();
  endtask

  // Frames of each irregular profile alternate with frames of a regular profile of another memory,
  // with continuous LLR input
  task irregular_back_to_back();
    int irregular_profiles[$];
    int partners[$];
    int candidates[$];
    int bank;
    int memory;
    int profile;
    int length;
    int shorten;
    int n;
    channel_e channel;
    bank = env.shared.active_bank;
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(bank, p) == 0 || !env.profile_irregular(p)) continue;
      memory = tb_profile_memory(bank, p);
      candidates.delete();
      for (int q = 0; q < PROFILES; q++) begin
        if (tb_profile_enabled(bank, q) == 0 || env.profile_irregular(q)) continue;
        if (tb_profile_memory(bank, q) != memory) candidates.push_back(q);
      end
      if (candidates.size() == 0) continue;
      irregular_profiles.push_back(p);
      partners.push_back(candidates[random.below(candidates.size())]);
    end
    if (irregular_profiles.size() == 0) begin
      env.shared.error("no irregular profile has a regular partner of another memory");
      return;
    end

    all_stalls(0, 1);
    env.llr.stall.paused = 1'b1;
    n = 0;
    for (int round = 0; round < 2; round++) begin
      foreach (irregular_profiles[k]) begin
        for (int side = 0; side < 2; side++) begin
          profile = side == 0 ? irregular_profiles[k] : partners[k];
          env.frame_size(profile, n % 3 == 0 ? SIZE_ONE_BEAT : SIZE_BEATS, length, shorten);
          channel = n % 2 == 0 ? CHANNEL_NOISELESS : CHANNEL_AWGN;
          env.submit_dec(env.make_dec(profile, length, shorten, channel, 3.0));
          env.submit_enc(env.make_enc(profile, length, shorten, SHAPE_NORMAL, 0));
          n++;
        end
      end
    end
    env.cycles(64);
    env.llr.stall.paused = 1'b0;
    env.drain();
  endtask

  // Noiseless frames of every irregular image and of the testbench's own irregular copy, eight to
  // a bank. Decoder frames come from the model's encoder, and where the block has the encoder every
  // coded frame also comes back through the demapper model. Each must decode to its information.
  task irregular_noiseless();
    int images[$];
    int entries[PROFILES];
    int next;
    int memory;
    int capacity;
    int length;
    int shorten;
    int sent;
    int exact;
    int noisy;
    images = env.irregular;
    if (env.thin_image() >= 0) images.push_back(env.thin_image());
    noisy = env.noisy_percent;
    env.noisy_percent = 0;
    env.board.loopback_enabled = env.shared.has_encoder;
    all_stalls(10, 4);
    exact = env.board.dec_exact;
    sent  = 0;
    next  = 0;
    while (next < images.size()) begin
      foreach (entries[p]) begin
        entries[p] = next < images.size() ? images[next] : -1;
        next++;
      end
      env.load_bank(entries);
      env.commit();
      for (int p = 0; p < PROFILES; p++) begin
        if (tb_profile_enabled(env.shared.active_bank, p) == 0) continue;
        memory = tb_profile_memory(env.shared.active_bank, p);
        for (int kind = 0; kind < 4; kind++) begin
          case (kind)
            0: begin
              // N <= m_s, which needs a memory of 32 or more
              if (memory < MIN_FRAME) continue;
              length  = random.between(MIN_FRAME, memory);
              shorten = 0;
            end
            1: begin
              length = random.between(memory + 2 < MIN_FRAME ? MIN_FRAME : memory + 2, memory + 40);
              capacity = (length - memory) * tb_profile_info_bits(env.shared.active_bank, p);
              shorten = env.shared.has_shortening ? random.between(1, capacity - 1) : 0;
            end
            2: env.frame_size(p, SIZE_ONE_BEAT, length, shorten);
            default: begin
              length = random.between(memory + 2 < MIN_FRAME ? MIN_FRAME : memory + 2, memory + 60);
              shorten = 0;
            end
          endcase
          env.submit_dec(env.make_dec(p, length, shorten, CHANNEL_NOISELESS));
          env.submit_enc(env.make_enc(p, length, shorten, SHAPE_NORMAL, 0));
          sent += env.shared.has_encoder ? 2 : 1;
        end
      end
      env.drain();
    end
    env.board.loopback_enabled = 1'b0;
    env.noisy_percent = noisy;
    $display(
        "irregular profiles: %0d images, %0d of %0d noiseless frames decoded to their information",
        images.size(), env.board.dec_exact - exact, sent);
    if (env.board.dec_exact - exact != sent)
      env.shared.error($sformatf(
                       "irregular profiles: %0d noiseless frames sent, %0d checked against their information",
                       sent,
                       env.board.dec_exact - exact
                       ));
  endtask

  // Errors between good frames

  task test_errors();
    int profile;
    int length;
    int shorten;
    int tail_profile;
    int slots;
    int capacity;
    int beats;
    tb_dec_job dec_job;
    tb_enc_job enc_job;
    env.setup_tables(PROFILES - 2);
    all_stalls(10, 4);

    // Decoder: invalid descriptors, early and missing tlast
    env.submit_dec(good_dec());
    for (int kind = 0; kind < 12; kind++) begin
      case (kind % 4)
        0: begin
          env.invalid_descriptor(profile, length, shorten);
          slots   = random.between(1, 6);
          dec_job = env.make_dec(profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, slots);
        end
        1: begin
          profile = enabled_profile();
          env.frame_size(profile, SIZE_BEATS, length, shorten);
          slots = kind < 4 ? 1 : random.between(1, length - 1);
          dec_job = env.make_dec(profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_EARLY,
                                 slots - 1);
        end
        2: begin
          profile = enabled_profile();
          env.frame_size(profile, SIZE_BEATS, length, shorten);
          slots = kind < 4 ? 1 : random.between(1, 5);
          dec_job =
              env.make_dec(profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_MISSING, slots);
        end
        default: begin
          // Invalid descriptor whose packet also ends early
          env.invalid_descriptor(profile, length, shorten);
          dec_job = env.make_dec(profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 1);
        end
      endcase
      env.submit_dec(dec_job);
      env.submit_dec(good_dec());
    end

    // Encoder: the same between good frames
    env.submit_enc(good_enc());
    for (int kind = 0; kind < 12; kind++) begin
      case (kind % 4)
        0: begin
          env.invalid_descriptor(profile, length, shorten);
          enc_job = env.make_enc(profile, length, shorten, SHAPE_ANY, random.between(1, 4));
        end
        1: begin
          profile = enabled_profile();
          env.frame_size(profile, SIZE_LONG, length, shorten);
          slots   = random.between(1, needed_beats(profile, length, shorten) - 1);
          enc_job = env.make_enc(profile, length, shorten, SHAPE_EARLY, slots);
        end
        2: begin
          profile = enabled_profile();
          env.frame_size(profile, SIZE_BEATS, length, shorten);
          enc_job = env.make_enc(profile, length, shorten, SHAPE_MISSING, random.between(1, 3));
        end
        default: begin
          // Invalid with B = 0 sends one ignored beat, followed by two valid frames
          profile = enabled_profile();
          enc_job = env.make_enc(profile, random.between(1, MIN_FRAME - 1), 0, SHAPE_ANY, 1);
          env.submit_enc(enc_job);
          enc_job = good_enc(profile);
          env.submit_enc(enc_job);
          enc_job = good_enc(profile);
        end
      endcase
      env.submit_enc(enc_job);
      env.submit_enc(good_enc());
    end

    // Valid frames with B = 0 on both directions, one beat each
    tail_profile = enabled_profile();
    env.submit_enc(good_enc(tail_profile, SIZE_TAIL_ONLY));
    env.submit_enc(good_enc(tail_profile, SIZE_TAIL_ONLY));
    env.submit_enc(good_enc());
    env.submit_dec(good_dec(tail_profile, SIZE_TAIL_ONLY));
    env.submit_dec(good_dec());
    env.drain();
    env.check_counters();

    // A burst of invalid descriptors with the egress stalled
    env.dec_out.stall.paused = 1'b1;
    env.enc_out.stall.paused = 1'b1;
    for (int n = 0; n < 30; n++) begin
      if (n % 10 == 5) begin
        env.submit_dec(good_dec());
        env.submit_enc(good_enc());
      end
      env.invalid_descriptor(profile, length, shorten);
      slots = random.between(1, 3);
      env.submit_dec(env.make_dec(profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, slots
                     ));
      env.invalid_descriptor(profile, length, shorten);
      slots = random.between(1, 2);
      env.submit_enc(env.make_enc(profile, length, shorten, SHAPE_ANY, slots));
    end
    env.cycles(5000);
    env.dec_out.stall.paused = 1'b0;
    env.enc_out.stall.paused = 1'b0;
    env.drain();

    // Without shortening a descriptor with S > 0 is invalid, even where S fits the frame
    if (!env.shared.has_shortening) begin
      for (int n = 0; n < 8; n++) begin
        profile = enabled_profile();
        env.frame_size(profile, n < 4 ? SIZE_ONE_BEAT : SIZE_BEATS, length, shorten);
        capacity = tb_frame_bits(env.shared.active_bank, profile, length, 0);
        shorten = random.between(1, capacity);
        beats = (capacity - shorten + BEAT_W - 1) / BEAT_W;
        dec_job = env.make_dec(profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_NORMAL, 0);
        enc_job = env.make_enc(profile, length, shorten, SHAPE_ANY, beats > 0 ? beats : 1);
        if (dec_job.valid() || enc_job.valid())
          env.shared.error($sformatf("model: S %0d taken without shortening", shorten));
        env.submit_dec(dec_job);
        env.submit_enc(enc_job);
        env.submit_dec(good_dec());
        env.submit_enc(good_enc());
      end
      env.drain();
    end
  endtask

  // Tables and commit

  task test_commit();
    int entries[PROFILES];
    int length;
    int shorten;
    int profile;
    int second;
    int image;
    int rule;
    int bank;
    int word;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] original;
    logic [APB_ADDR_W-1:0] address;

    // Commit with the encoder idle, then rewrite and commit again
    env.setup_tables(PROFILES - 2);
    for (int p = 0; p < PROFILES; p++)
      if (tb_profile_enabled(env.shared.active_bank, p) != 0) env.submit_enc(good_enc(p));
    env.drain();
    for (int round = 0; round < 2; round++) begin
      rewrite_entries(entries);
      env.load_bank(entries);
      env.commit();
      for (int p = 0; p < PROFILES; p++) begin
        if (tb_profile_enabled(env.shared.active_bank, p) == 0) continue;
        env.submit_enc(good_enc(p));
        env.submit_dec(good_dec(p));
      end
      env.drain();
    end
    env.check_counters();

    // A commit that breaks each rule is refused with its profile and rule
    for (rule = 1; rule <= 7; rule++) begin
      foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
      profile = enabled_profile();
      image   = tb_image_violate(entries[profile], rule, random.next());
      if (image < 0) begin
        env.shared.error($sformatf("testbench: no table found that breaks rule %0d", rule));
        continue;
      end
      entries[profile] = image;
      second = enabled_profile(profile);
      if (second > profile) begin
        image = tb_image_violate(entries[second], rule % 7 + 1, random.next());
        if (image >= 0) entries[second] = image;
      end
      env.load_bank(entries);
      env.commit();
      if (env.expected_commit_rule() != rule)
        env.shared.error(
            $sformatf(
            "testbench: table meant to break rule %0d breaks %0d", rule, env.expected_commit_rule()
            ));
      env.cycles(2);
      if (bus.irq !== 1'b1) env.shared.error("irq low after a refused commit");
      env.check_counters();
      env.submit_dec(good_dec());
      env.submit_enc(good_enc());
      env.drain();
    end

    // A SHIFT above 4 breaks rule 1
    foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
    profile = enabled_profile();
    entries[profile] = tb_image_reshift(entries[profile], SOFT_SHIFTS + random.below(3));
    env.load_bank(entries);
    env.commit();
    if (env.expected_commit_rule() != 1)
      env.shared.error($sformatf(
                       "model: a SHIFT of %0d breaks rule %0d",
                       env.image_shift(
                           entries[profile]
                       ),
                       env.expected_commit_rule()
                       ));
    env.check_counters();
    env.submit_dec(good_dec());
    env.drain();

    // A rotation field between delta and the absent marker breaks rule 1, here in an irregular
    // profile
    foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
    profile = enabled_profile();
    image = env.thin_image() >= 0 ? env.thin_image() : entries[profile];
    entries[profile] = tb_image_rotation_above(image, random.next());
    env.load_bank(entries);
    env.commit();
    if (env.expected_commit_rule() != 1)
      env.shared.error(
          $sformatf(
          "model: a rotation field between delta and 31 breaks rule %0d", env.expected_commit_rule()
          ));
    env.check_counters();
    env.submit_dec(good_dec());
    env.drain();

    // Irregular profiles that meet every rule commit, then decode and encode bit-exactly
    foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
    profile = enabled_profile();
    second  = enabled_profile(profile);
    if (env.thin_image() >= 0) entries[profile] = env.thin_image();
    if (env.irregular.size() > 0 && second >= 0)
      entries[second] = env.irregular[random.below(env.irregular.size())];
    env.load_bank(entries);
    env.commit();
    if (env.expected_commit_rule() != 0)
      env.shared.error(
          $sformatf(
          "model: irregular tables that meet every rule break rule %0d", env.expected_commit_rule()
          ));
    image = 0;
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(env.shared.active_bank, p) == 0 || !env.profile_irregular(p)) continue;
      image++;
      env.frame_size(p, SIZE_BEATS, length, shorten);
      env.submit_dec(env.make_dec(p, length, shorten, CHANNEL_NOISELESS));
      env.submit_dec(env.make_dec(p, length, shorten, CHANNEL_AWGN, 3.0));
      env.submit_enc(env.make_enc(p, length, shorten, SHAPE_NORMAL, 0));
    end
    if (image == 0) env.shared.error("no irregular profile was committed");
    env.drain();
    env.check_counters();

`ifdef HV_LAYOUT
    // K = 18 does not divide the 48-symbol slot, so a profile with it breaks rule 1
    foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
    profile = enabled_profile();
    entries[profile] = tb_image_degree(entries[profile], 2);
    env.load_bank(entries);
    env.commit();
    if (env.expected_commit_rule() != 1)
      env.shared.error($sformatf(
                       "model: a K = 18 profile breaks rule %0d", env.expected_commit_rule()));
    env.check_counters();
    env.submit_dec(good_dec());
    env.submit_enc(good_enc());
    env.drain();
`endif

    // Queued descriptors of the old bank keep it locked after a commit. Both descriptor FIFOs are
    // filled while no LLR slot or information beat is sent, so that some descriptors must still
    // be queued whatever the block prepares ahead. Their profile is the same in the new bank, so
    // the ones left waiting at the port may be stamped with either bank.
    profile = enabled_profile();
    rewrite_entries(entries);
    entries[profile] = env.committed_image[env.shared.active_bank][profile];
    env.llr.stall.paused = 1'b1;
    env.info.stall.paused = 1'b1;
    for (int n = 0; n < 2 * DESC_FIFO_DEPTH; n++) begin
      env.submit_dec(good_dec(profile, SIZE_ONE_BEAT));
      env.submit_enc(good_enc(profile, SIZE_ONE_BEAT));
    end
    while (!env.dec_desc.blocked(64) || !env.enc_desc.blocked(64)) env.cycles(1);
    env.load_bank(entries);
    env.commit();
    env.check_register(ADDR_STATUS, 32'h1 << STATUS_INACTIVE_LOCKED,
                       "STATUS with old descriptors queued", 32'h1 << STATUS_INACTIVE_LOCKED);
    bank = 1 - env.shared.active_bank;
    word = random.below(PROFILE_WORDS);
    address = env.table_address(bank, profile, word);
    env.read_register(address, original);
    env.write_register(address, ~original, 4'hf, 1'b1);
    env.read_register(address, data);
    if (data !== original) begin
      env.shared.error($sformatf(
                       "table word 0x%03h changed from 0x%08h to 0x%08h by a refused write",
                       address,
                       original,
                       data
                       ));
      tb_table_write(bank, profile, word, data, 'hf);
    end

    // A commit of the locked bank waits for those descriptors
    env.commit_start();
    env.cycles(500);
    env.check_register(ADDR_STATUS, 32'h1 << STATUS_COMMIT_PENDING, "STATUS while the commit waits",
                       32'h1 << STATUS_COMMIT_PENDING);
    env.check_register(ADDR_CTRL, 32'h1 << CTRL_COMMIT, "CTRL while the commit waits",
                       32'h1 << CTRL_COMMIT);
    env.llr.stall.paused  = 1'b0;
    env.info.stall.paused = 1'b0;
    env.commit_finish(200_000);
    env.drain();

    // The other bank is free again
    env.wait_inactive_free();
    address =
        env.table_address(1 - env.shared.active_bank, random.below(PROFILES), PROFILE_WORDS - 1);
    data = APB_DATA_W'(random.next());
    env.write_register(address, data);
    env.check_register(address, data, "table word after the bank was freed");
    env.check_counters();

    // Commits while descriptors are queued in both FIFOs under random stalls
    random_stalls(30, 8);
    fork
      decoder_generator(frames == 0 ? 24 : frames, 5);
      encoder_generator(frames == 0 ? 24 : frames, 5);
      begin
        for (int n = 0; n < 3; n++) begin
          env.cycles(random.between(300, 2000));
          rewrite_entries(entries);
          env.load_bank(entries);
          env.commit();
        end
      end
    join
    env.drain();
  endtask

  // Reset in mid-traffic

  task test_reset();
    int rounds = frames == 0 ? 3 : frames;
    env.setup_tables(PROFILES - 1);
    for (int round = 0; round < rounds; round++) begin
      random_stalls(30, 8);
      stop_generators = 1'b0;
      fork
        decoder_generator(1000, 5);
        encoder_generator(1000, 5);
        begin
          env.cycles(random.between(1500, 5000));
          stop_generators = 1'b1;
        end
      join

      // Reset, with a transfer on every input port in the first cycle after it
      $display("cycle %0d: reset with %0d decoded and %0d coded frames outstanding", bus.cycle,
               env.board.dec_expected.size(), env.board.enc_expected.size());
      env.reset(random.between(1, 12), 1'b1);
      while (!env.first_read.done) env.cycles(1);
      if (env.first_read.error || env.first_read.read_data !== '0)
        env.shared.error($sformatf(
                         "STATUS read in the first cycle after reset: 0x%08h, PSLVERR %b",
                         env.first_read.read_data,
                         env.first_read.error
                         ));
      env.drain();
      env.check_counters();

      // Clean operation
      env.setup_tables(PROFILES - 1);
      for (int n = 0; n < 4; n++) begin
        env.submit_dec(good_dec(-1, env.random_size()));
        env.submit_enc(good_enc(-1, env.random_size()));
      end
      env.drain();
      env.check_counters();
    end
  endtask

  // Corner cases of the requirements

  task test_corner();
    int entries[PROFILES];
    int memory;
    int first;
    int second;
    int profile;
    int columns;
    int length;
    int shorten;
    int slot;
    tb_dec_job job;
    env.setup_tables(PROFILES);
    all_stalls(10, 4);

    // Frames no longer than their termination tail
    for (int p = 0; p < PROFILES; p++) begin
      memory = tb_profile_memory(env.shared.active_bank, p);
      if (memory >= MIN_FRAME) begin
        length = MIN_FRAME;
        env.submit_dec(env.make_dec(p, length, 0, CHANNEL_NOISELESS, 0.0, SHAPE_NORMAL, 0));
        env.submit_enc(env.make_enc(p, length, 0, SHAPE_NORMAL, 0));
        length = memory;
        env.submit_dec(env.make_dec(p, length, 0, CHANNEL_AWGN, 2.0, SHAPE_NORMAL, 0));
        env.submit_enc(env.make_enc(p, length, 0, SHAPE_NORMAL, 0));
      end
      length = memory + 1 < MIN_FRAME ? MIN_FRAME : memory + 1;
      env.submit_dec(env.make_dec(p, length, 0, CHANNEL_NOISELESS, 0.0, SHAPE_NORMAL, 0));
      env.submit_enc(env.make_enc(p, length, 0, SHAPE_NORMAL, 0));
    end
    env.drain();

    // The longest frame on both directions
    profile = enabled_profile();
    env.submit_dec(env.make_dec(profile, MAX_FRAME, 0, CHANNEL_AWGN, 3.0, SHAPE_NORMAL, 0));
    env.submit_enc(env.make_enc(profile, MAX_FRAME, 0, SHAPE_NORMAL, 0));
    env.drain();

    // Back-to-back frames of different memory, continuous input
    first  = -1;
    second = -1;
    for (int p = 0; p < PROFILES; p++) begin
      memory = tb_profile_memory(env.shared.active_bank, p);
      if (first < 0) first = p;
      else if (second < 0 && memory != tb_profile_memory(env.shared.active_bank, first)) second = p;
    end
    if (second < 0) begin
      env.shared.error("the tables hold no two profiles of different memory");
      second = first;
    end
    all_stalls(0, 1);
    env.board.latency_mode = tb_scoreboard::LATENCY_CONTINUOUS;
    for (int n = 0; n < 10; n++) begin
      profile = n % 2 == 0 ? first : second;
      env.frame_size(profile, n < 4 ? SIZE_ONE_BEAT : SIZE_BEATS, length, shorten);
      env.submit_dec(env.make_dec(profile, length, shorten, CHANNEL_AWGN, 3.0, SHAPE_NORMAL, 0));
      env.submit_enc(env.make_enc(profile, length, shorten, SHAPE_NORMAL, 0));
    end
    env.drain();
    env.board.latency_mode = tb_scoreboard::LATENCY_OFF;

    // Egress stall in mid-window
    for (int n = 0; n < 4; n++) begin
      env.frame_size(enabled_profile(), SIZE_LONG, length, shorten);
      env.submit_dec(good_dec(-1, SIZE_LONG));
    end
    env.cycles(DECODER_LATENCY + random.between(100, 400));
    // The stall ends once the decoder has stood still for 500 cycles, since it stays so until
    // dec_out is ready again
    env.dec_out.stall.paused = 1'b1;
    wait_decoder_stopped(500, 3000);
    env.dec_out.stall.paused = 1'b0;
    env.drain();

    // All LLRs at full magnitude, with the wrong sign on every variable of one check
    all_stalls(10, 4);
    for (int n = 0; n < 12; n++) begin
      profile = enabled_profile();
      columns = tb_profile_columns(env.shared.active_bank, profile);
      env.frame_size(profile, SIZE_BEATS, length, shorten);
      job  = env.make_dec(profile, length, shorten, CHANNEL_FULL, 0.0, SHAPE_NORMAL, 0);
      slot = n % 3 == 0 ? 0 : n % 3 == 1 ? length - 1 : random.below(length);
      if (n < 9)
        tb_dec_flip_check(job.id, random.below(ROWS), slot, random.below(SLOT_SYMBOLS / columns));
      else tb_dec_flip_symbol(job.id, slot, random.below(SLOT_SYMBOLS));
      env.finish_dec(job);
      env.submit_dec(job);
    end
    env.drain();

    // A table commit while the old profile still decodes
    profile = enabled_profile();
    for (int n = 0; n < 4; n++) begin
      env.submit_dec(good_dec(profile, SIZE_LONG));
      env.submit_enc(good_enc(profile, SIZE_LONG));
    end
    while (env.board.dec_expected.size() > 2) env.cycles(1);
    foreach (entries[p]) entries[p] = env.committed_image[env.shared.active_bank][p];
    first = tb_image_reoffset(entries[profile]);
    if (first >= 0) entries[profile] = first;
    env.load_bank(entries);
    env.commit();
    for (int n = 0; n < 4; n++) begin
      env.submit_dec(good_dec(profile, SIZE_BEATS));
      env.submit_enc(good_enc(profile, SIZE_BEATS));
    end
    env.drain();
  endtask

  // Latency of every profile for B = 0, B <= 128 and B > 128

  // Three frames of every enabled profile on both directions, the descriptors queued ahead
  task latency_round(tb_scoreboard::latency_e mode, output int frames_sent);
    frames_sent = 0;
    env.board.latency_mode = mode;
    if (mode == tb_scoreboard::LATENCY_CONTINUOUS) env.board.start_encoder_timing();
    env.llr.stall.paused = 1'b1;
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(env.shared.active_bank, p) == 0) continue;
      for (int size = SIZE_TAIL_ONLY; size <= SIZE_BEATS; size++) begin
        env.submit_dec(good_dec(p, size_e'(size)));
        env.submit_enc(good_enc(p, size_e'(size)));
        frames_sent++;
      end
    end
    env.cycles(64);
    env.llr.stall.paused = 1'b0;
    env.drain();
    env.board.latency_mode   = tb_scoreboard::LATENCY_OFF;
    env.board.encoder_timing = 1'b0;
  endtask

  // Every usable image, eight to a bank
  task latency_rounds(tb_scoreboard::latency_e mode);
    int entries [PROFILES];
    int next;
    int checked;
    int sent;
    next = 0;
    while (next < env.usable.size()) begin
      for (int p = 0; p < PROFILES; p++) begin
        entries[p] = next < env.usable.size() ? env.usable[next] : -1;
        next++;
      end
      env.load_bank(entries);
      env.commit();
      checked = env.board.latency_checked;
      if (mode == tb_scoreboard::LATENCY_CONTINUOUS) all_stalls(0, 1);
      else env.llr.stall.set(30, 6);
      latency_round(mode, sent);
      if (mode == tb_scoreboard::LATENCY_CONTINUOUS && env.board.latency_checked - checked != sent)
        env.shared.error($sformatf(
                         "latency: only %0d of %0d frames had continuous input",
                         env.board.latency_checked - checked,
                         sent
                         ));
    end

    $display("%s     N      B  latency  stalls  pass", pad("profile", 16));
    foreach (env.board.latency_rows[n]) $display("%s", env.board.latency_rows[n]);
  endtask

  // Short frames of two profiles

  // Each round sends a noiseless and a noisy decoder frame and a coded frame of one profile, then
  // the same of the other, so that the decoder holds frames of both profiles at once. Between
  // rounds the two table entries swap their images by a commit. The second image is irregular
  // when the build has one, so the netlist also sees absent entries.
  task test_gate();
    int entries[PROFILES];
    int chosen[2];
    int images[2];
    int length;
    int shorten;
    int rounds = frames == 0 ? 2 : frames;
    if (env.regular.size() < 1 || env.regular.size() + env.irregular.size() < 2) begin
      env.shared.error("the gate test needs two usable profile images, one of them regular");
      return;
    end
    images[0] = env.regular[0];
    images[1] = env.irregular.size() > 0 ? env.irregular[0] : env.regular[1];
    foreach (entries[p]) entries[p] = -1;
    chosen[0] = random.below(PROFILES);
    chosen[1] = (chosen[0] + random.between(1, PROFILES - 1)) % PROFILES;
    entries[chosen[0]] = images[0];
    entries[chosen[1]] = images[1];
    env.load_bank(entries);
    env.commit();
    all_stalls(10, 4);

    for (int round = 0; round < rounds; round++) begin
      if (round > 0) begin
        entries[chosen[0]] = images[round%2];
        entries[chosen[1]] = images[1-round%2];
        env.load_bank(entries);
        env.commit();
      end
      foreach (chosen[k]) begin
        $display("cycle %0d: frames of profile %0d (%s)", bus.cycle, chosen[k], env.image_name(
                 env.shared.active_bank, chosen[k]));
        env.frame_size(chosen[k], SIZE_BEATS, length, shorten);
        env.submit_dec(env.make_dec(chosen[k], length, shorten, CHANNEL_NOISELESS));
        env.frame_size(chosen[k], SIZE_BEATS, length, shorten);
        env.submit_dec(env.make_dec(chosen[k], length, shorten, CHANNEL_AWGN, 3.0));
        env.frame_size(chosen[k], SIZE_BEATS, length, shorten);
        env.submit_enc(env.make_enc(chosen[k], length, shorten, SHAPE_NORMAL, 0));
      end
    end
    env.drain();
    $display("cycle %0d: every frame seen", bus.cycle);
  endtask

  // Control outputs after the first reset

  // Every tvalid, tready and tlast output, pready, pslverr and irq must be 0 or 1 in each cycle
  // from the release of the first reset on, with the block started from unknown values
  task test_xstart();
    int count = frames == 0 ? 64 : frames;
    int unknown = 0;
    logic [12:0] controls;
    logic [12:0] unknown_bits;
    logic [12:0] shown_bits = '0;
    for (int n = 0; n < count; n++) begin
      controls = {
        bus.dec_desc_tready,
        bus.llr_tready,
        bus.dec_out_tvalid,
        bus.dec_out_tlast,
        bus.soft_out_tvalid,
        bus.soft_out_tlast,
        bus.enc_desc_tready,
        bus.enc_in_tready,
        bus.enc_out_tvalid,
        bus.enc_out_tlast,
        bus.pready,
        bus.pslverr,
        bus.irq
      };
      for (int b = 0; b < $bits(controls); b++) unknown_bits[b] = $isunknown(controls[b]);
      if (unknown_bits != '0) unknown++;

      // Shown whenever the set of unknown outputs changes
      if (unknown_bits != shown_bits)
        $display(
            "cycle %0d after reset: dec_desc_tready %b, llr_tready %b, dec_out_tvalid %b, dec_out_tlast %b, soft_out_tvalid %b, soft_out_tlast %b, enc_desc_tready %b, enc_in_tready %b, enc_out_tvalid %b, enc_out_tlast %b, pready %b, pslverr %b, irq %b",
            n,
            controls[12],
            controls[11],
            controls[10],
            controls[9],
            controls[8],
            controls[7],
            controls[6],
            controls[5],
            controls[4],
            controls[3],
            controls[2],
            controls[1],
            controls[0]
        );
      shown_bits = unknown_bits;
      env.cycles(1);
    end
    if (unknown > 0)
      env.shared.error(
          $sformatf("a control output is unknown in %0d of %0d cycles after reset", unknown, count
          ));
    else $display("control outputs known in each of %0d cycles after reset", count);
    env.check_register(ADDR_ID, ID_VALUE, "ID");
    env.check_register(ADDR_STATUS, '0, "STATUS");

    // The first exits of each stage read window and record words not written since reset, which
    // never count, so frames through every stage carry neither ECC status bit and the ECC
    // registers stay clear
    env.check_ecc_registers();
    env.setup_tables(2);
    for (int n = 0; n < 4; n++) env.submit_dec(good_dec(-1, SIZE_BEATS));
    env.drain();
  endtask

  // Input utilization with back-to-back 256-slot frames of random profiles

  task test_throughput();
    localparam int unsigned LENGTH = 256;
    real utilization;
    real coded_rate;
    channel_e channel;
    longint unsigned span;
    if (frames == 0) frames = 12;
    env.setup_tables(PROFILES);
    all_stalls(0, 1);

    // Descriptors queued ahead
    env.llr.stall.paused  = 1'b1;
    env.info.stall.paused = 1'b1;
    for (int n = 0; n < frames; n++) begin
      channel = random.chance(50) ? CHANNEL_AWGN : CHANNEL_NOISELESS;
      env.submit_dec(env.make_dec(enabled_profile(), LENGTH, 0, channel, 3.5));
      env.submit_enc(env.make_enc(enabled_profile(), LENGTH, 0, SHAPE_NORMAL, 0));
    end
    env.cycles(64);
    env.llr.clear_measurement();
    env.board.clear_measurement();
    env.board.start_encoder_timing();
    env.llr.stall.paused  = 1'b0;
    env.info.stall.paused = 1'b0;
    env.drain();
    env.board.encoder_timing = 1'b0;

    span = env.llr.last_accept - env.llr.first_accept + 1;
    utilization = real'(env.llr.accepted) / real'(span);
    $display("decoder input: %0d LLR slots in %0d cycles, utilization %.2f%%", env.llr.accepted,
             span, 100.0 * utilization);
    if (env.llr.accepted != longint'(frames) * LENGTH)
      env.shared.error(
          $sformatf("decoder input: %0d slots accepted, %0d sent", env.llr.accepted, frames * LENGTH
          ));
    if (utilization < 0.98)
      env.shared.error($sformatf(
                       "decoder input utilization %.2f%% is below 98%%", 100.0 * utilization));
    span = env.board.coded_last - env.board.coded_first + 1;
    coded_rate = real'(env.board.coded_slots) / real'(span);
    $display("encoder output: %0d coded slots in %0d cycles, %.2f%% of cycles",
             env.board.coded_slots, span, 100.0 * coded_rate);
  endtask

  // Back-to-back frames with continuous input: every ordered pair of K, then 32-slot frames

  // K of a profile image from its CFG word
  function int image_columns(int image);
    return 6 * (int'(tb_image_word(image, 0) >> 4 & 3) + 1);
  endfunction

  task test_back_to_back();
    // Each ordered pair of the four K follows once in this walk
    int walk[$] = '{0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3, 0};
    int entries[PROFILES];
    int by_k[4][$];
    int used[$];
    int profile;
    int length;
    int shorten;
    int k;
    if (frames == 0) frames = 12;

    // Two images of each K where the build has them, the second of another memory
    foreach (env.usable[n]) begin
      k = image_columns(env.usable[n]) / 6 - 1;
      if (by_k[k].size() < 2) by_k[k].push_back(env.usable[n]);
    end
    foreach (entries[p]) entries[p] = -1;
    for (int p = 0; p < PROFILES; p++) begin
      k = p % 4;
      if (by_k[k].size() == 0) begin
        env.shared.error($sformatf("no profile image with K = %0d", 6 * (k + 1)));
        continue;
      end
      entries[p] = by_k[k][(p/4)%by_k[k].size()];
    end
    env.load_bank(entries);
    env.commit();
    all_stalls(0, 1);

    // Two rounds of the walk, the second with the other image of each K
    for (int round = 0; round < 2; round++) begin
      env.llr.stall.paused = 1'b1;
      foreach (walk[n]) begin
        profile = walk[n] + 4 * round;
        env.frame_size(profile, n % 3 == 0 ? SIZE_ONE_BEAT : SIZE_BEATS, length, shorten);
        env.submit_dec(env.make_dec(
                       profile, length, shorten, CHANNEL_NOISELESS, 0.0, SHAPE_NORMAL, 0));
        env.submit_enc(env.make_enc(profile, length, shorten, SHAPE_NORMAL, 0));
      end
      env.cycles(64);
      env.llr.stall.paused = 1'b0;
      env.drain();
    end

    // 32-slot frames back to back fill a stage's record queue as far as they can
    for (int n = 0; n < PROFILES; n++) begin
      if (tb_profile_memory(env.shared.active_bank, n) < MIN_FRAME) used.push_back(n);
    end
    if (used.size() == 0) for (int n = 0; n < PROFILES; n++) used.push_back(n);
    env.llr.stall.paused = 1'b1;
    for (int n = 0; n < frames; n++) begin
      profile = used[n%used.size()];
      env.submit_dec(env.make_dec(profile, MIN_FRAME, 0, CHANNEL_AWGN, 3.0, SHAPE_NORMAL, 0));
    end
    env.cycles(64);
    env.llr.stall.paused = 1'b0;
    env.drain();
  endtask
  // Soft output

  // Random frames with random backpressure on each decoder output, and long holds of one output
  // while the other runs ahead
  task test_soft_backpressure();
    if (frames == 0) frames = 60;
    env.setup_tables(PROFILES - 1);
    random_stalls(30, 8);
    stop_generators = 1'b0;
    fork
      begin
        decoder_generator(frames, 16);
        stop_generators = 1'b1;
      end
      begin
        while (!stop_generators) begin
          output_stalls(random.below(5));
          for (int n = random.between(500, 3000); n > 0 && !stop_generators; n--) env.cycles(1);
          env.dec_out.stall.paused  = 1'b0;
          env.soft_out.stall.paused = 1'b0;
        end
      end
    join
    env.dec_out.stall.paused  = 1'b0;
    env.soft_out.stall.paused = 1'b0;
    env.drain();
  endtask

  // Stalls of the two decoder outputs: 0 and 1 hold one of them, the others stall each on its own
  function void output_stalls(int mode);
    env.llr.stall.set(random.below(31), random.between(1, 6));
    env.dec_out.stall.set(random.below(61), random.between(1, 30));
    env.soft_out.stall.set(random.below(61), random.between(1, 30));
    case (mode)
      0: begin
        env.soft_out.stall.paused = 1'b1;
        env.dec_out.stall.set(random.below(11), random.between(1, 4));
      end
      1: begin
        env.dec_out.stall.paused = 1'b1;
        env.soft_out.stall.set(random.below(11), random.between(1, 4));
      end
      2: env.dec_out.stall.set(0, 1);
      3: env.soft_out.stall.set(0, 1);
      default: ;
    endcase
  endfunction

  // A long frame without shortening, so that it has many beats
  function tb_dec_job long_dec();
    int profile = enabled_profile();
    int length;
    int shorten;
    env.frame_size(profile, SIZE_LONG, length, shorten);
    return env.make_dec(profile, length, 0, CHANNEL_AWGN, 3.0 + real'(random.below(20)) / 10.0);
  endfunction

  // Input utilization with a soft_out sink that takes soft beat i only D cycles after it took hard
  // beat i, with back-to-back 256-slot frames of random profiles and descriptors queued ahead
  task test_soft_delay();
    localparam int unsigned LENGTH = 256;
    int delays[3] = '{1, 4, 12};
    real utilization;
    channel_e channel;
    longint unsigned span;
    if (frames == 0) frames = 12;
    env.setup_tables(PROFILES);
    all_stalls(0, 1);

    foreach (delays[d]) begin
      if (env.shared.has_soft) env.soft_out.follow_dec_out(delays[d]);
      env.llr.stall.paused = 1'b1;
      for (int n = 0; n < frames; n++) begin
        channel = random.chance(50) ? CHANNEL_AWGN : CHANNEL_NOISELESS;
        env.submit_dec(env.make_dec(enabled_profile(), LENGTH, 0, channel, 3.5));
      end
      env.cycles(64);
      env.llr.clear_measurement();
      env.llr.stall.paused = 1'b0;
      env.drain();
      env.soft_out.stop_following();

      span = env.llr.last_accept - env.llr.first_accept + 1;
      utilization = real'(env.llr.accepted) / real'(span);
      $display("soft delay %0d: %0d LLR slots in %0d cycles, utilization %.2f%%", delays[d],
               env.llr.accepted, span, 100.0 * utilization);
      if (env.llr.accepted != longint'(frames) * LENGTH)
        env.shared.error($sformatf(
                         "soft delay %0d: %0d slots accepted, %0d sent",
                         delays[d],
                         env.llr.accepted,
                         frames * LENGTH
                         ));
      if (utilization < 0.98)
        env.shared.error(
            $sformatf(
            "soft delay %0d: input utilization %.2f%% is below 98%%", delays[d], 100.0 * utilization
            ));
    end
  endtask

  // One decoder output held while the other is always ready, until the decoder stops; the free
  // output must then lead by 15 or 16 beats. Without the soft output, soft_out_tready stays low
  // throughout and the decoder must not stop for it.
  task test_soft_hold();
    int rounds = frames == 0 ? 2 : frames;
    env.setup_tables(PROFILES);
    if (!env.shared.has_soft) env.soft_out.stall.paused = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      hold_round(1'b1);
      hold_round(1'b0);
    end
    env.soft_out.stall.paused = 1'b0;
  endtask

  localparam longint unsigned STOPPED_CYCLES = 300;

  // The free output still has frames to deliver
  function bit free_pending(bit hold_soft);
    if (hold_soft || !env.shared.has_soft) return env.board.dec_expected.size() > 0;
    return env.board.soft_expected.size() > 0;
  endfunction

  task hold_round(bit hold_soft);
    tb_stall held;
    string held_name;
    string free_name;
    longint unsigned held_taken;
    longint unsigned free_taken;
    longint unsigned start;
    longint unsigned accepted;
    longint unsigned low;
    longint unsigned lead;
    longint unsigned quiet;
    bit stopped;
    all_stalls(0, 1);
    if (!env.shared.has_soft) env.soft_out.stall.paused = 1'b1;
    held = hold_soft ? env.soft_out.stall : env.dec_out.stall;
    held_name = hold_soft ? "soft_out" : "dec_out";
    free_name = hold_soft ? "dec_out" : "soft_out";

    // Long frames, so that the decoder still has LLR slots when it stops
    for (int n = 0; n < 4; n++) env.submit_dec(long_dec());
    start = env.board.dec_beats_taken;
    while (env.board.dec_beats_taken < start + 3) env.cycles(1);
    held.paused = 1'b1;

    // The tready already driven for the next edge still takes a beat
    env.cycles(1);
    held_taken = hold_soft ? env.board.soft_beats_taken : env.board.dec_beats_taken;

    // The decoder has stopped when it has neither advanced nor taken an LLR slot for a while
    quiet = 0;
    start = bus.cycle;
    while (quiet < STOPPED_CYCLES && bus.cycle - start < 20_000 && free_pending(
        hold_soft
    )) begin
      accepted = env.llr.accepted;
      low = bus.advance_low;
      env.cycles(1);
      if (env.llr.accepted == accepted && bus.advance_low != low) quiet++;
      else quiet = 0;
    end
    stopped = quiet >= STOPPED_CYCLES;

    if (hold_soft && !env.shared.has_soft) begin
      if (stopped)
        env.shared.error($sformatf(
                         "decoder stopped in cycle %0d with soft_out_tready low in a build without the soft output",
                         bus.cycle - STOPPED_CYCLES
                         ));
      else $display("cycle %0d: soft_out_tready held low, the decoder goes on", bus.cycle);
      held.paused = 1'b0;
      env.soft_out.stall.paused = 1'b1;
      env.drain();
      return;
    end

    free_taken = hold_soft ? env.board.dec_beats_taken : env.board.soft_beats_taken;
    if (!stopped) begin
      env.shared.error($sformatf(
                       "%s held since cycle %0d: the decoder has not stopped", held_name, start));
    end else if (!env.shared.has_soft) begin
      $display("cycle %0d: dec_out held, the decoder stopped", bus.cycle - STOPPED_CYCLES);
    end else begin
      lead = free_taken - (hold_soft ? env.board.soft_beats_taken : env.board.dec_beats_taken);
      $display("cycle %0d: %s held, the decoder stopped with %s %0d beats ahead",
               bus.cycle - STOPPED_CYCLES, held_name, free_name, lead);
      if ((hold_soft ? env.board.soft_beats_taken : env.board.dec_beats_taken) != held_taken)
        env.shared.error($sformatf("%s took beats while it was held", held_name));
      if (lead + 1 < longint'(SOFT_FIFO_DEPTH) || lead > longint'(SOFT_FIFO_DEPTH))
        env.shared.error($sformatf(
                         "%s held: the decoder stopped with %s %0d beats ahead, expected %0d or %0d",
                         held_name,
                         free_name,
                         lead,
                         SOFT_FIFO_DEPTH - 1,
                         SOFT_FIFO_DEPTH
                         ));
    end
    held.paused = 1'b0;
    if (!env.shared.has_soft) env.soft_out.stall.paused = 1'b1;
    env.drain();
  endtask

  // Reset while one decoder output is several beats ahead of the other inside a frame, then clean
  // frames on both outputs
  task test_soft_reset();
    int rounds = frames == 0 ? 3 : frames;
    tb_stall held;
    bit hold_soft;
    int target;
    longint unsigned start;
    tb_dec_job hard_job;
    tb_dec_job soft_job;
    for (int round = 0; round < rounds; round++) begin
      env.setup_tables(PROFILES - 1);
      all_stalls(0, 1);
      env.llr.stall.set(10, 4);
      for (int n = 0; n < 3; n++) env.submit_dec(long_dec());

      // Hold one output inside the first frame until the other leads by the target
      hold_soft = round % 2 == 0;
      held = hold_soft ? env.soft_out.stall : env.dec_out.stall;
      target = random.between(3, 12);
      start = env.board.dec_beats_taken;
      while (env.board.dec_beats_taken < start + 2) env.cycles(1);
      env.cycles(random.below(8));
      held.paused = 1'b1;
      start = bus.cycle;
      while (env.board.lead() < longint'(target) && bus.cycle - start < 20_000) env.cycles(1);
      hard_job = env.board.dec_expected.size() > 0 ? env.board.dec_expected[0] : null;
      soft_job = env.board.soft_expected.size() > 0 ? env.board.soft_expected[0] : null;
      if (env.board.lead() < longint'(target) || hard_job == null || hard_job != soft_job) begin
        env.shared.error($sformatf(
                         "soft reset: %s held, the outputs are %0d beats apart, not %0d inside one frame",
                         hold_soft ? "soft_out" : "dec_out",
                         env.board.lead(),
                         target
                         ));
      end else begin
        $display("cycle %0d: reset with dec_out at beat %0d and soft_out at beat %0d of %s",
                 bus.cycle, hard_job.beats_seen, soft_job.soft_beats_seen, hard_job.describe());
      end
      env.reset(random.between(1, 12), 1'b0);
      held.paused = 1'b0;
      env.drain();
      env.check_counters();

      // Clean frames after the reset, with stalls on both outputs
      env.setup_tables(PROFILES - 1);
      random_stalls(30, 8);
      for (int n = 0; n < 6; n++) env.submit_dec(good_dec(-1, env.random_size()));
      env.drain();
      env.check_counters();
    end
  endtask
endclass
