// Stage gating: gated and ungated frames, the places where a settle mark meets its frame, ECC
// injections into skipping stages and the switching of the stages with and without gating
class tb_gate_tests extends tb_ecc_tests;

  // Stage spacing L and mark delay V of the build
  protected int spacing;
  protected int mark_delay;

  // Frames of the current test, kept until they have been sent
  protected tb_dec_job batch[$];

  function new(virtual tb_fec_if bus);
    super.new(bus);
  endfunction

  virtual task run_more(string test, output bit known);
    spacing = tb_stage_spacing();
    mark_delay = tb_mark_delay();
    if (spacing != int'(WINDOW) + 4)
      env.shared.error($sformatf("model: stage spacing %0d, WINDOW + 4 is %0d", spacing, WINDOW + 4
                       ));
    known = 1'b1;
    case (test)
      "gate_random": test_gate_random();
      "gate_noiseless": test_gate_noiseless();
      "gate_places": test_gate_places();
      "gate_together": test_gate_together();
      "gate_long": test_gate_long();
      "gate_invalid": test_gate_invalid();
      "gate_reset": test_gate_reset();
      "gate_ecc": test_gate_ecc();
      "gate_switching": test_gate_switching();
      default: super.run_more(test, known);
    endcase
  endtask

  // Rule

  // Stages that process a frame settled in stage settled (-1 for never), by the rule
  function int rule_stages(bit gated, int settled, int length);
    int first;
    if (!gated || settled < 0) return DECODER_STAGES;
    first = settled + (length - 1 + mark_delay + spacing - 1) / spacing;
    return first < DECODER_STAGES ? first : DECODER_STAGES;
  endfunction

  // Tables

  // Each usable image of the entries gated with the given chance; the first enabled entry is
  // always gated and the second never, so that a table has both kinds
  function void gate_entries(ref int entries[PROFILES], input int percent);
    int enabled = 0;
    bit gated;
    for (int p = 0; p < PROFILES; p++) begin
      if (entries[p] < 0) continue;
      gated = enabled == 0 || (enabled > 1 && random.chance(percent));
      if (gated) entries[p] = tb_image_regate(entries[p], 1);
      enabled++;
    end
  endfunction

  // Count gated copies of regular images and, with ungated set, one ungated regular image of
  // another memory where the build has one
  task gated_tables(int count, bit ungated = 1'b0);
    int entries[PROFILES];
    int pool[$];
    int pick;
    pool = env.regular.size() > 0 ? env.regular : env.usable;
    foreach (entries[p]) entries[p] = -1;
    for (int p = 0; p < count && p < PROFILES; p++) begin
      entries[p] = tb_image_regate(pool[p%pool.size()], 1);
    end
    if (ungated && count < PROFILES) begin
      pick = pool[0];
      foreach (pool[n]) begin
        if (env.image_memory(pool[n]) != env.image_memory(pool[0])) pick = pool[n];
      end
      entries[count] = pick;
    end
    env.load_bank(entries);
    env.commit();
  endtask

  function bit profile_gated(int profile);
    return tb_profile_gate(env.shared.active_bank, profile) != 0;
  endfunction

  // An enabled profile with GATE as given, or -1
  function int gated_profile(bit gated);
    int choices[$];
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(env.shared.active_bank, p) != 0 && profile_gated(p) == gated)
        choices.push_back(p);
    end
    return choices.size() == 0 ? -1 : choices[random.below(choices.size())];
  endfunction

  // Frames

  // A noisy frame that the model settles in the target stage (-1 for never), found by walking
  // Eb/N0 down while frames settle earlier and up while they settle later or never; null when
  // none was found. A noiseless frame settles in stage 0.
  function tb_dec_job settled_dec(int profile, int length, int shorten, int target,
                                  int tries = 1000, bit report = 1'b1);
    tb_dec_job job;
    real ebn0 = 3.0;
    int settled;
    if (target == 0) return env.make_dec(profile, length, shorten, CHANNEL_NOISELESS);
    for (int n = 0; n < tries; n++) begin
      job = env.make_settled_dec(profile, length, shorten, ebn0, target, settled);
      if (job != null) return job;
      if (settled < 0 || settled > target) ebn0 += 0.02 * real'(random.between(1, 5));
      else ebn0 -= 0.02 * real'(random.between(1, 5));
      if (ebn0 < 0.0) ebn0 = 0.0;
      if (ebn0 > 8.0) ebn0 = 8.0;
    end
    if (report)
      env.shared.error($sformatf(
                       "testbench: no frame of profile %0d with N %0d settles in stage %0d after %0d tries",
                       profile,
                       length,
                       target,
                       tries
                       ));
    return null;
  endfunction

  // The same from any enabled profile with GATE as given, trying them in random order
  function tb_dec_job settled_any(bit gated, int length, int target, bit report = 1'b1);
    int choices[$];
    int pick;
    tb_dec_job job;
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(env.shared.active_bank, p) != 0 && profile_gated(p) == gated)
        choices.push_back(p);
    end
    while (choices.size() > 0) begin
      pick = random.below(choices.size());
      job  = settled_dec(choices[pick], length, 0, target, 1000, 1'b0);
      if (job != null) return job;
      choices.delete(pick);
    end
    if (report)
      env.shared.error($sformatf(
                       "testbench: no frame of a%s gated profile with N %0d settles in stage %0d",
                       gated ? "" : "n un",
                       length,
                       target
                       ));
    return null;
  endfunction

  // The model's STAGES and settling stage of a frame against what the test meant
  function void expect_frame(tb_dec_job job, int settled, int stages = -1);
    if (job == null) return;
    if (settled >= -1 && job.settled != settled)
      env.shared.error(
          $sformatf(
          "model: %s settles in stage %0d, expected %0d", job.describe(), job.settled, settled));
    if (stages >= 0 && job.stages != stages)
      env.shared.error(
          $sformatf(
          "model: %s leaves with STAGES %0d, expected %0d", job.describe(), job.stages, stages));
  endfunction

  // Sends the batch with continuous LLR input, descriptors queued ahead and both outputs ready
  task send_back_to_back();
    all_stalls(0, 1);
    env.llr.stall.paused = 1'b1;
    foreach (batch[n]) env.submit_dec(batch[n]);
    batch.delete();
    env.cycles(64);
    env.llr.stall.paused = 1'b0;
    env.drain();
  endtask

  // Sends each frame of the batch on its own into an empty decoder, the next as soon as the one
  // before has left
  task send_alone();
    all_stalls(0, 1);
    foreach (batch[n]) begin
      env.submit_dec(batch[n]);
      while (!env.idle()) env.cycles(1);
    end
    batch.delete();
    env.drain();
  endtask

  task send_stalled();
    random_stalls(40, 12);
    foreach (batch[n]) env.submit_dec(batch[n]);
    batch.delete();
    env.drain();
  endtask

  // Tests

  // Random traffic of gated and ungated profiles, then neighbours of the two kinds back to back
  task test_gate_random();
    int entries[PROFILES];
    if (frames == 0) frames = 60;
    env.choose_mixed_entries(PROFILES - 1, entries);
    gate_entries(entries, 50);
    env.load_bank(entries);
    env.commit();
    random_stalls(40, 12);
    stop_generators = 1'b0;
    fork
      begin
        fork
          decoder_generator(frames, 8);
          encoder_generator(frames / 2, 8);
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
    env.check_counters();
    gate_neighbours();
  endtask

  // A gated and an ungated profile of different memory where the tables have them take turns,
  // with frames that settle early and late, continuous LLR input and encoder frames alongside
  task gate_neighbours();
    int gated;
    int ungated;
    int profile;
    int length;
    int shorten;
    gated   = gated_profile(1'b1);
    ungated = -1;
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(env.shared.active_bank, p) == 0 || profile_gated(p)) continue;
      if (ungated < 0 || tb_profile_memory(
              env.shared.active_bank, p
          ) != tb_profile_memory(
              env.shared.active_bank, gated
          ))
        ungated = p;
    end
    if (gated < 0 || ungated < 0) begin
      env.shared.error("the tables hold no gated and ungated profile");
      return;
    end
    for (int n = 0; n < 12; n++) begin
      profile = n % 2 == 0 ? gated : ungated;
      case (n % 3)
        0: begin
          length  = MIN_FRAME;
          shorten = 0;
        end
        1: begin
          length  = spacing - mark_delay + 1;
          shorten = 0;
        end
        default: env.frame_size(profile, SIZE_BEATS, length, shorten);
      endcase
      if (length <= tb_profile_memory(env.shared.active_bank, profile))
        env.frame_size(profile, SIZE_BEATS, length, shorten);
      batch.push_back(settled_dec(profile, length, shorten, n % 4 == 3 ? random.between(1, 4) : 0));
      env.submit_enc(env.make_enc(profile, length, shorten, SHAPE_NORMAL, 0));
    end
    send_back_to_back();
  endtask

  // Noiseless frames of every image, gated: each settles in stage 0 and leaves with the STAGES of
  // the rule; N = 32 gives STAGES 1 and soft values of 7 and -7. In the full build the lengths of
  // the specification's table are checked against it as well.
  task test_gate_noiseless();
    int images[$];
    int entries[PROFILES];
    int next;
    int lengths[$];
    bit table_checked;
    int table_lengths[7] = '{32, 64, 128, 256, 512, 870, 871};
    int table_skipped[7] = '{11, 11, 10, 8, 5, 1, 0};
    int saturated = 0;
    tb_dec_job job;
    images = env.usable;
    if (env.thin_image() >= 0) images.push_back(env.thin_image());
    all_stalls(10, 4);
    next = 0;
    while (next < images.size()) begin
      table_checked = 1'b0;
      foreach (entries[p]) begin
        entries[p] = next < images.size() ? tb_image_regate(images[next], 1) : -1;
        next++;
      end
      env.load_bank(entries);
      env.commit();
      for (int p = 0; p < PROFILES; p++) begin
        if (tb_profile_enabled(env.shared.active_bank, p) == 0) continue;
        lengths = '{
            MIN_FRAME,
            spacing - mark_delay + 1,
            spacing - mark_delay + 2,
            2 * spacing - mark_delay + 1
        };
        lengths.push_back(random.between(MIN_FRAME, 12 * spacing));

        // The table of the specification, once a bank
        if (spacing == 80 && !table_checked)
          foreach (table_lengths[n]) lengths.push_back(table_lengths[n]);
        table_checked = 1'b1;
        foreach (lengths[n]) begin
          job = env.make_dec(p, lengths[n], 0, n == 1 ? CHANNEL_FULL : CHANNEL_NOISELESS);
          expect_frame(job, 0, rule_stages(1'b1, 0, lengths[n]));
          if (spacing == 80 && n >= 5 && job.stages != int'(DECODER_STAGES) - table_skipped[n-5])
            env.shared.error($sformatf(
                             "model: %s leaves with STAGES %0d, the table gives %0d skipped",
                             job.describe(),
                             job.stages,
                             table_skipped[n-5]
                             ));
          if (lengths[n] == MIN_FRAME && job.user_bits > 0) begin
            saturated++;
            if (tb_dec_soft_saturated(job.id) == 0)
              env.shared.error($sformatf(
                               "model: %s has soft values other than 7 and -7", job.describe()));
          end
          env.submit_dec(job);
        end

        // A shortened frame
        if (env.shared.has_shortening) begin
          int length;
          int shorten;
          env.frame_size(p, SIZE_ONE_BEAT, length, shorten);
          job = env.make_dec(p, length, shorten, CHANNEL_NOISELESS);
          expect_frame(job, 0, rule_stages(1'b1, 0, length));
          env.submit_dec(job);
        end
      end
      env.drain();
    end
    if (saturated == 0)
      env.shared.error("no noiseless gated frame of N = 32 with information was sent");
    $display("gate noiseless: %0d frames of N = 32 with soft values of 7 and -7", saturated);
  endtask

  // Lengths that put the settle mark of a frame settled in stage s in each place, with the mark
  // reaching its record N - 1 + V advances after the frame started in s: in the settling stage's
  // own queue, one advance before the frame starts in stage s + k, exactly as it starts there (on
  // the record between the stages), one advance after, and in a later stage's queue
  function void place_lengths(ref int lengths[$], ref string names[$]);
    int later;
    lengths.delete();
    names.delete();
    lengths.push_back(MIN_FRAME);
    names.push_back("own queue");
    lengths.push_back(random.between(MIN_FRAME, spacing - mark_delay - 1));
    names.push_back("own queue");
    for (int k = 1; k < DECODER_STAGES; k++) begin
      lengths.push_back(k * spacing - mark_delay);
      names.push_back($sformatf("advance before the start in s + %0d", k));
      lengths.push_back(k * spacing - mark_delay + 1);
      names.push_back($sformatf("start in s + %0d", k));
      lengths.push_back(k * spacing - mark_delay + 2);
      names.push_back($sformatf("advance after the start in s + %0d", k));
    end
    later = random.between(3, DECODER_STAGES - 1);
    lengths.push_back(random.between(spacing - mark_delay + 3, 2 * spacing - mark_delay - 1));
    names.push_back("queue of s + 1");
    lengths.push_back(random.between(
                      (later - 1) * spacing - mark_delay + 3, later * spacing - mark_delay - 1));
    names.push_back($sformatf("queue of s + %0d", later - 1));
  endfunction

  // Noiseless frames settled in stage 0 at every place of the mark, back to back, alone and with
  // stalls. The rounds back to back and with stalls also have noisy frames of the same lengths
  // settled in a later stage where the rule leaves a stage to skip. The full-size model is
  // several times slower, so the full build runs the first round only.
  task test_gate_places();
    int lengths[$];
    string names[$];
`ifdef HV_LAYOUT
    int rounds = frames == 0 ? 3 : frames;
`else
    int rounds = frames == 0 ? 1 : frames;
`endif
    int profile;
    int reach;
    int settled;
    tb_dec_job job;
    gated_tables(3, 1'b1);
    place_lengths(lengths, names);
    for (int round = 0; round < rounds; round++) begin
      foreach (lengths[n]) begin
        profile = gated_profile(1'b1);
        job = env.make_dec(profile, lengths[n], 0, CHANNEL_NOISELESS);
        expect_frame(job, 0, rule_stages(1'b1, 0, lengths[n]));
        if (round == 0)
          $display("gate places: N %0d, mark %s, STAGES %0d", lengths[n], names[n], job.stages);
        batch.push_back(job);
        reach = (lengths[n] - 1 + mark_delay + spacing - 1) / spacing;
        if (round % 3 == 1 || reach >= DECODER_STAGES - 1 || random.chance(50)) continue;
        // Short frames seldom settle late, so stage 1 stands in when the drawn stage settles none
        settled = random.between(1, DECODER_STAGES - 1 - reach);
        job = settled_any(1'b1, lengths[n], settled, 1'b0);
        if (job == null) begin
          settled = 1;
          job = settled_any(1'b1, lengths[n], settled);
        end
        expect_frame(job, settled, rule_stages(1'b1, settled, lengths[n]));
        if (job != null) batch.push_back(job);
      end
      case (round % 3)
        0: send_back_to_back();
        1: send_alone();
        default: send_stalled();
      endcase
    end
  endtask

  // Several stages settle different frames in one advance: gated noiseless frames of N = L back
  // to back, where stage j judges a frame in the advance in which stage j + 1 judges the frame
  // before it, then frames of N = L settled in stages 0 to 10 in random order, with ungated ones
  task test_gate_together();
    int count = frames == 0 ? 16 : frames;
    int targets[$];
    int pick;
    tb_dec_job job;
    gated_tables(2, 1'b1);
    for (int n = 0; n < count; n++) begin
      job = env.make_dec(gated_profile(1'b1), spacing, 0, CHANNEL_NOISELESS);
      expect_frame(job, 0, rule_stages(1'b1, 0, spacing));
      batch.push_back(job);
    end
    send_back_to_back();

    for (int round = 0; round < 2; round++) begin
      targets.delete();
      for (int stage = 0; stage < DECODER_STAGES - 1; stage++) targets.push_back(stage);
      while (targets.size() > 0) begin
        pick = random.below(targets.size());
        job  = settled_any(!(round == 1 && random.chance(30)), spacing, targets[pick]);
        if (job != null) begin
          expect_frame(job, targets[pick], rule_stages(job.gated, targets[pick], spacing));
          batch.push_back(job);
        end
        targets.delete(pick);
      end
      $display("gate together: round %0d, %0d frames of N = %0d settled in stages 0 to 10", round,
               batch.size(), spacing);
      send_back_to_back();
    end
  endtask

  // Gated frames too long for any stage to skip them. The longest frame that stage 11 still skips
  // when it settles in stage 0 and the shortest that it does not, then longer frames noiseless
  // and noisy, and the longest frame.
  task test_gate_long();
    int longest_skipped = (DECODER_STAGES - 1) * spacing - mark_delay + 1;
    int length;
    int profile;
    real ebn0;
    tb_dec_job job;
    gated_tables(3, 1'b1);
    profile = gated_profile(1'b1);
    job = env.make_dec(profile, longest_skipped, 0, CHANNEL_NOISELESS);
    expect_frame(job, 0, DECODER_STAGES - 1);
    batch.push_back(job);
    job = env.make_dec(profile, longest_skipped + 1, 0, CHANNEL_NOISELESS);
    expect_frame(job, 0, DECODER_STAGES);
    batch.push_back(job);
    job = settled_dec(profile, longest_skipped - spacing, 0, 1);
    expect_frame(job, 1, DECODER_STAGES - 1);
    if (job != null) batch.push_back(job);
    job = settled_dec(profile, longest_skipped - spacing + 1, 0, 1);
    expect_frame(job, 1, DECODER_STAGES);
    if (job != null) batch.push_back(job);
    for (int n = 0; n < 6; n++) begin
      profile = gated_profile(1'b1);
      length = random.between(longest_skipped + 1, 2000);
      ebn0 = 3.0 + real'(random.below(16)) / 10.0;
      job = env.make_dec(profile, length, 0, n % 2 == 0 ? CHANNEL_NOISELESS : CHANNEL_AWGN, ebn0);
      expect_frame(job, -2, DECODER_STAGES);
      batch.push_back(job);
    end
    job = env.make_dec(gated_profile(1'b1), MAX_FRAME, 0, CHANNEL_NOISELESS);
    expect_frame(job, 0, DECODER_STAGES);
    batch.push_back(job);
    send_stalled();
  endtask

  // Runs of invalid descriptors between a gated and an ungated frame, in both orders. Error
  // frames are never numbered, so runs of 31, 32, 63 and 64 would move a numbering that counted
  // them onto the frame numbers of the frames around them.
  task test_gate_invalid();
    int runs[4] = '{31, 32, 63, 64};
    int sides[2];
    int profile;
    int length;
    int shorten;
    tb_dec_job job;
    gated_tables(1, 1'b1);
    sides[0] = gated_profile(1'b1);
    sides[1] = gated_profile(1'b0);
    if (sides[0] < 0 || sides[1] < 0) begin
      env.shared.error("the tables hold no gated and ungated profile");
      return;
    end
    for (int round = 0; round < 4; round++) begin
      foreach (runs[r]) begin
        for (int n = 0; n < 3; n++) begin
          profile = sides[(n+round)%2];
          length  = n == 1 ? spacing : MIN_FRAME;
          if (length <= tb_profile_memory(env.shared.active_bank, profile))
            length = tb_profile_memory(env.shared.active_bank, profile) + 2;
          job = settled_dec(profile, length, 0, n == 2 ? random.between(1, 3) : 0);
          if (job != null) batch.push_back(job);
          if (n == 2) break;
          for (int e = 0; e < runs[r]; e++) begin
            env.invalid_descriptor(profile, length, shorten);
            batch.push_back(
                env.make_dec(
                profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, random.between(1, 3)));
          end
        end
      end
      if (round < 2) send_back_to_back();
      else send_stalled();
    end
  endtask

  // Resets while settle marks are in flight: 32-slot gated frames back to back, each settled in
  // stage 0 with its mark on the way, cut at a random point; then frames of both kinds after the
  // reset
  task test_gate_reset();
    int rounds = frames == 0 ? 3 : frames;
    int profile;
    int length;
    int shorten;
    tb_dec_job first;
    tb_dec_job job;
    for (int round = 0; round < rounds; round++) begin
      gated_tables(2, 1'b1);
      all_stalls(0, 1);
      env.llr.stall.paused = 1'b1;
      for (int n = 0; n < 20; n++) begin
        profile = n % 7 == 6 ? gated_profile(1'b0) : gated_profile(1'b1);
        job = env.make_dec(profile, n % 5 == 4 ? spacing : MIN_FRAME, 0, CHANNEL_NOISELESS);
        env.submit_dec(job);
        if (n == 0) first = job;
      end
      env.cycles(64);
      env.llr.stall.paused = 1'b0;
      while (!first.sent) env.cycles(1);
      env.cycles(random.between(1, 20 * MIN_FRAME + DECODER_LATENCY));
      $display("cycle %0d: reset with %0d decoded frames outstanding", bus.cycle,
               env.board.dec_expected.size());
      env.reset(random.between(1, 12), 1'b0);
      env.drain();
      env.check_counters();

      gated_tables(2, 1'b1);
      random_stalls(30, 8);
      for (int n = 0; n < 8; n++) begin
        profile = n % 3 == 2 ? gated_profile(1'b0) : gated_profile(1'b1);
        env.frame_size(profile, env.random_size(), length, shorten);
        env.submit_dec(env.make_dec(
                       profile, length, shorten, n % 2 == 0 ? CHANNEL_NOISELESS : CHANNEL_AWGN, 3.5
                       ));
      end
      env.drain();
      env.check_counters();
    end
  endtask

  // Single flips in the window, record and control words of stages that skip the frame. The
  // frame is the first after the arm, so it owns the word; the first counted read corrects it
  // once, and the frame carries ECC_CORRECTED and stays exact. The record data of stage 11 is
  // never read.
  task test_gate_ecc();
    int memories[3] = '{MEMORY_WINDOW, MEMORY_RECORD, MEMORY_CONTROL};
    int widths[$];
    int lengths[4];
    int count = frames == 0 ? 12 : frames;
    int memory;
    int stage;
    int last;
    place_t place;
    tb_dec_job job;
    if (!has_ecc) begin
      env.shared.error("gate_ecc needs window memory ECC");
      return;
    end
    gated_tables(2, 1'b1);
    window_widths(widths);
    lengths = '{MIN_FRAME, spacing - mark_delay + 1, 2 * spacing - mark_delay, 3 * spacing};

    // Every stage has taken a window of slots, so that its exits count
    all_stalls(10, 4);
    for (int n = 0; n < 4; n++) env.submit_dec(good_dec(gated_profile(1'b0)));
    env.drain();
    env.check_ecc_registers();

    for (int n = 0; n < count; n++) begin
      memory = memories[n%3];
      job = env.make_dec(gated_profile(1'b1), lengths[random.below(4)], 0, CHANNEL_NOISELESS);
      expect_frame(job, 0, rule_stages(1'b1, 0, job.length));
      last  = memory == MEMORY_RECORD ? DECODER_STAGES - 2 : DECODER_STAGES - 1;
      stage = random.between(job.stages, last);
      place = make_place(stage, memory, widths[n%widths.size()], 1'b0);
      $display("cycle %0d: %s, STAGES %0d, injection into stage %0d", bus.cycle, job.describe(),
               job.stages, stage);
      idle_jobs.push_back(job);
      idle_jobs.push_back(good_dec(gated_profile(1'b0)));
      inject_idle(place);
    end

    job = env.make_dec(gated_profile(1'b1), MIN_FRAME, 0, CHANNEL_NOISELESS);
    idle_jobs.push_back(job);
    inject_idle(make_place(DECODER_STAGES - 1, MEMORY_RECORD, 0, 1'b0));
    env.drain();
    $display("gate ECC: %0d injections into skipping stages, %0d frames flagged", injections,
             flagged_frames);
  endtask

  // The same noisy frames at the FER 1e-2 point of the 5/6 profile (3.26 dB at N = 256), once
  // gated and once not. The watch module of every stage counts its datapath switching by the GATE
  // of its newest frame. The gated frames must toggle fewer bits than the ungated ones, and skip
  // exactly the stage-slots that the model gives them, by their status and by STAGES_SKIPPED. A
  // build without K = 18 takes its regular image of the largest memory at 3 dB.
  task test_gate_switching();
    localparam int unsigned LENGTH = 256;
    int count = frames == 0 ? 16 : frames;
    int image = -1;
    int entries[PROFILES];
    real ebn0;
    tb_dec_job halves[2][$];
    logic [APB_DATA_W-1:0] counter[3];
    longint unsigned toggled[2];
    longint unsigned model_frames[2];
    longint unsigned model_slots[2];
    longint unsigned seen_slots[2];
    logic [APB_DATA_W-1:0] counted;
    foreach (env.regular[n]) begin
      if (image_columns(env.regular[n]) != 18) continue;
      if (image < 0 || env.image_memory(env.regular[n]) > env.image_memory(image))
        image = env.regular[n];
    end
    ebn0 = 3.26;
    if (image < 0) begin
      ebn0  = 3.0;
      image = env.regular[0];
      foreach (env.regular[n]) begin
        if (env.image_memory(env.regular[n]) > env.image_memory(image)) image = env.regular[n];
      end
    end
    if (!$test$plusargs("switching"))
      env.shared.error("gate switching: run without +switching, so no stage counts its switching");
    foreach (entries[p]) entries[p] = -1;
    entries[0] = tb_image_regate(image, 1);
    entries[1] = image;
    env.load_bank(entries);
    env.commit();
    $display("gate switching: %s, N %0d, %.2f dB, %0d frames", tb_image_name(image), LENGTH, ebn0,
             count);

    for (int n = 0; n < count; n++) begin
      halves[1].push_back(env.make_dec(0, LENGTH, 0, CHANNEL_AWGN, ebn0));
      halves[0].push_back(env.make_dec_copy(halves[1][n], 1));
    end

    // Gated half first, then the ungated copies
    env.read_register(APB_ADDR_W'(ADDR_COUNTERS + 4 * COUNT_STAGES_SKIPPED), counter[0],
                      !env.shared.has_statistics);
    tb_switching_clear();
    for (int half = 0; half < 2; half++) begin
      batch = halves[1-half];
      send_back_to_back();
      env.read_register(APB_ADDR_W'(ADDR_COUNTERS + 4 * COUNT_STAGES_SKIPPED), counter[half+1],
                        !env.shared.has_statistics);
    end
    toggled[0] = tb_switching(0);
    toggled[1] = tb_switching(1);

    // Skipped stage-frames and stage-slots of each half, by the model and by the frames' status
    for (int gate = 0; gate < 2; gate++) begin
      model_frames[gate] = 0;
      model_slots[gate]  = 0;
      seen_slots[gate]   = 0;
      foreach (halves[gate][n]) begin
        tb_dec_job job = halves[gate][n];
        model_frames[gate] += env.board.skipped(job.stages);
        model_slots[gate] += longint'(job.length) * env.board.skipped(job.stages);
        if (job.stages_seen < 0)
          env.shared.error($sformatf("gate switching: %s left without its status", job.describe()));
        else seen_slots[gate] += longint'(job.length) * env.board.skipped(job.stages_seen);
      end
    end
    $display("gate switching: %0d toggled datapath register bits with GATE set, %0d clear",
             toggled[1], toggled[0]);
    $display("gate switching: gated frames took %.2f stages on average, %0d stage-frames skipped",
             DECODER_STAGES - real'(model_frames[1]) / real'(count), model_frames[1]);
    $display("gate switching: stage-slots skipped %0d gated and %0d ungated, model %0d and %0d",
             seen_slots[1], seen_slots[0], model_slots[1], model_slots[0]);

    if (toggled[1] >= toggled[0])
      env.shared.error($sformatf(
                       "gate switching: gated frames toggled %0d bits, ungated frames %0d",
                       toggled[1],
                       toggled[0]
                       ));
    for (int gate = 0; gate < 2; gate++) begin
      if (seen_slots[gate] != model_slots[gate])
        env.shared.error($sformatf(
                         "gate switching: %s frames skipped %0d stage-slots, the model gives %0d",
                         gate == 1 ? "gated" : "ungated",
                         seen_slots[gate],
                         model_slots[gate]
                         ));
      counted = counter[2-gate] - counter[1-gate];
      if (env.shared.has_statistics && longint'(counted) != model_frames[gate])
        env.shared.error($sformatf(
                         "gate switching: STAGES_SKIPPED grew by %0d over %s frames, model %0d",
                         counted,
                         gate == 1 ? "gated" : "ungated",
                         model_frames[gate]
                         ));
    end
  endtask
endclass
