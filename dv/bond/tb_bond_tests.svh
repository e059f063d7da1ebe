// Test sequences of the bonded block, selected by +test=NAME
class tb_bond_tests;
  protected virtual tb_fec_if lane0;
  protected virtual tb_fec_if lane1;
  protected virtual tb_bond_if bond;
  protected tb_random random;
  tb_bond_env env;
  string name;
  int frames;
  int longest;
  int reset_cycles;

  // Options of the block, set by tb_bond_top from its parameters
  bit has_encoder = 1'b1;
  bit has_statistics = 1'b1;
  bit has_shortening = 1'b1;
  bit has_soft = 1'b1;
  bit has_ecc = 1'b1;

  function new(virtual tb_fec_if lane0, virtual tb_fec_if lane1, virtual tb_bond_if bond);
    this.lane0 = lane0;
    this.lane1 = lane1;
    this.bond  = bond;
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

    env = new(lane0, lane1, bond, seed);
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
      "random": test_random();
      "skew": test_skew();
      "framing": test_framing();
      "invalid": test_invalid();
      "flags_full": test_flags_full();
      "latency": test_latency();
      "throughput": test_throughput();
      "xstart": test_xstart();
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

  // Each stream end gets its own stall rate, up to percent, and each coded lane its own
  function void random_stalls(int unsigned percent, int unsigned longest);
    env.dec_desc.stall.set(random.below(percent + 1), random.between(1, longest));
    env.enc_desc.stall.set(random.below(percent + 1), random.between(1, longest));
    foreach (env.lane_llr[lane])
    env.llr_stall(lane, random.below(percent + 1), random.between(1, longest));
    env.enc_in_stall(random.below(percent + 1), random.between(1, longest));
    env.dec_out_stall(random.below(percent + 1), random.between(1, longest));
    env.soft_out_stall(random.below(percent + 1), random.between(1, longest));

    // A coded lane now and then stalls past the slack of its output FIFO
    foreach (env.lane_enc_out[lane])
    env.enc_out_stall(lane, random.below(percent + 1), random.chance(25) ? random.between(
                      ENC_OUT_SLACK - 8, ENC_OUT_SLACK + 24) : random.between(1, longest));
  endfunction

  function int enabled_profile(int skip = -1);
    int choices[$];
    for (int p = 0; p < PROFILES; p++) begin
      if (p != skip && tb_profile_enabled(env.shared.active_bank, p) != 0) choices.push_back(p);
    end
    return choices.size() == 0 ? -1 : choices[random.below(choices.size())];
  endfunction

  // A pair of a valid descriptor with the given framing cases
  function tb_bond_pair good_pair(int profile = -1, size_e size = SIZE_BEATS,
                                  shape_e shape0 = SHAPE_NORMAL, int arg0 = 0,
                                  shape_e shape1 = SHAPE_NORMAL, int arg1 = 0);
    int length;
    int shorten;
    real ebn0;
    channel_e channel;
    if (profile < 0) profile = enabled_profile();
    env.frame_size(profile, size, length, shorten);
    channel = env.random_channel(ebn0);
    return env.make_pair(profile, length, shorten, channel, ebn0, shape0, arg0, shape1, arg1);
  endfunction

  task wait_queue_below(int limit);
    while (env.lane_llr[0].waiting() >= limit || env.lane_llr[1].waiting() >= limit ||
           env.lane_info[0].waiting() >= limit)
      env.cycles(1);
  endtask

  task decoder_pairs(int count, int error_percent);
    tb_bond_pair pair;
    int made = 0;
    while (made < count) begin
      wait_queue_below(4);
      pair = env.random_pair(env.random_size(), error_percent);
      if (pair == null) begin
        env.cycles(8);
        continue;
      end
      env.submit_pair(pair);
      made++;
      env.cycles(random.below(150));
    end
  endtask

  task encoder_pairs(int count, int error_percent);
    tb_bond_pair pair;
    int made = 0;
    while (made < count) begin
      wait_queue_below(4);
      pair = env.random_enc_pair(env.random_size(), error_percent);
      if (pair == null) begin
        env.cycles(8);
        continue;
      end
      env.submit_enc_pair(pair);
      made++;
      env.cycles(random.below(150));
    end
  endtask

  // Random pairs

  // Rounds of decoder and encoder pairs with changing stalls on every stream, each coded lane
  // stalling on its own, and a random skew between the LLR lanes at the start of each round.
  // A few pairs have an invalid descriptor or a framing error on one lane or both.
  task test_random();
    int entries[PROFILES];
    int rounds = frames == 0 ? 4 : frames;
    int skew;
    int ahead;
    env.choose_mixed_entries(PROFILES - 1, entries);
    env.load_bank(entries);
    env.commit();
    for (int round = 0; round < rounds; round++) begin
      random_stalls(40, 8);
      skew = random.chance(30) ? random.between(DESKEW_SLACK - 4, 3 * DESKEW_SLACK) :
          random.below(DESKEW_SLACK);
      ahead = random.below(LANES);
      $display("cycle %0d: round %0d, lane %0d starts %0d cycles ahead", lane0.cycle, round, ahead,
               skew);
      env.pause_lanes(1'b1);
      fork
        decoder_pairs(5, 20);
        encoder_pairs(5, 20);
        begin
          env.cycles(random.below(100));
          env.skew_lanes(ahead, skew);
        end
      join
      env.drain();
    end
    $display("cycle %0d: every pair seen", lane0.cycle);
  endtask

  // Fixed skews

  // Pairs queued on both lanes, the lane ahead started the given number of cycles before the
  // other, both continuous and both outputs ready. With 64 slots of skew or fewer the lane ahead
  // never sees tready low, with 65 or more it does, and the lane behind never does.
  task test_skew();
    int skews[5] = '{0, 1, DESKEW_SLACK, DESKEW_SLACK + 1, 1000};
    int ahead;
    bit held_expected;
    env.setup_tables(PROFILES - 1);
    env.all_stalls(0, 1);
    env.pairs.latency_check = 1'b1;
    foreach (skews[n]) begin
      ahead = n % LANES;
      env.pause_lanes(1'b1);
      for (int p = 0; p < 4; p++) env.submit_pair(good_pair(-1, SIZE_LONG));
      env.cycles(64);
      env.clear_llr_held();
      env.skew_lanes(ahead, skews[n]);
      env.drain();
      held_expected = skews[n] > DESKEW_SLACK;
      $display(
          "skew %0d slots, lane %0d ahead: cycles with tready low while offering, lane 0 %0d, lane 1 %0d",
          skews[n], ahead, env.llr_held[0], env.llr_held[1]);
      if ((env.llr_held[ahead] > 0) != held_expected)
        env.shared.error($sformatf(
                         "skew %0d: lane %0d ahead saw tready low in %0d cycles, expected %s",
                         skews[n],
                         ahead,
                         env.llr_held[ahead],
                         held_expected ? "some" : "none"
                         ));
      if (env.llr_held[1-ahead] > 0)
        env.shared.error($sformatf(
                         "skew %0d: lane %0d behind saw tready low in %0d cycles",
                         skews[n],
                         1 - ahead,
                         env.llr_held[1-ahead]
                         ));
    end
    env.pairs.latency_check = 1'b0;
  endtask

  // Framing errors

  // Early, late and missing tlast on lane 0, on lane 1 and on both, at the boundaries of each
  // case, every one followed by a good pair. Missing means no tlast on slot N - 1 and a lone slot
  // with tlast after a short pause or one longer than the pair latency. Counters and interrupts are
  // checked after each group.
  task test_framing();
    int length;
    int shorten;
    int profile;
    env.setup_tables(PROFILES - 1);
    random_stalls(20, 4);
    for (int lanes = 1; lanes <= 3; lanes++) begin
      $display("cycle %0d: framing errors on %s", lane0.cycle,
               lanes == 3 ? "both lanes" : $sformatf("lane %0d", lanes - 1));
      framing_pair(lanes, SHAPE_EARLY, 0);
      framing_pair(lanes, SHAPE_EARLY, -2);
      framing_pair(lanes, SHAPE_EARLY, -3);
      framing_pair(lanes, SHAPE_MISSING, 1);
      framing_pair(lanes, SHAPE_MISSING, DESKEW_SLACK + 6);
      missing_pair(lanes, random.between(20, 200));
      missing_pair(lanes, env.pairs.latency_expected + 200);
      env.drain();
      env.check_counters();
    end

    // Both kinds at once, and the shortest frame
    profile = enabled_profile();
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    env.submit_pair(env.make_pair(
                    profile,
                    length,
                    shorten,
                    CHANNEL_NOISELESS,
                    0.0,
                    SHAPE_EARLY,
                    random.between(
                        1, length - 3
                    ),
                    SHAPE_MISSING,
                    2
                    ));
    env.submit_pair(good_pair());
    env.submit_pair(env.make_pair(
                    profile,
                    length,
                    shorten,
                    CHANNEL_AWGN,
                    3.0,
                    SHAPE_MISSING,
                    3,
                    SHAPE_EARLY,
                    random.between(
                        1, length - 3)
                    ));
    env.submit_pair(good_pair());
    env.frame_size(profile, SIZE_ONE_BEAT, length, shorten);
    if (length == MIN_FRAME)
      env.submit_pair(env.make_pair(
                      profile,
                      length,
                      shorten,
                      CHANNEL_NOISELESS,
                      0.0,
                      SHAPE_EARLY,
                      MIN_FRAME - 2,
                      SHAPE_EARLY,
                      0
                      ));
    env.submit_pair(good_pair());
  endtask

  // One pair with the case on the lanes of the mask, the other lane framed; a negative early
  // argument counts from N
  protected task framing_pair(int lanes, shape_e shape, int arg);
    int length;
    int shorten;
    int profile;
    shape_e shapes[LANES];
    int args[LANES];
    profile = enabled_profile();
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    foreach (shapes[lane]) begin
      shapes[lane] = lanes[lane] ? shape : SHAPE_NORMAL;
      args[lane]   = !lanes[lane] ? 0 : arg < 0 ? length + arg : arg;
    end
    env.submit_pair(
        env.make_pair(
        profile, length, shorten, CHANNEL_AWGN, 3.5, shapes[0], args[0], shapes[1], args[1]));
    env.submit_pair(good_pair());
    wait_queue_below(4);
  endtask

  // No tlast on slot N - 1: the lane pauses after it, and then sends a lone slot with tlast. A
  // pause longer than the pair latency lets the pair leave before the lane's tlast comes.
  protected task missing_pair(int lanes, int pause);
    tb_bond_pair pair;
    pair = good_pair(
        -1,
        SIZE_BEATS,
        lanes[0] ? SHAPE_MISSING : SHAPE_NORMAL,
        1,
        lanes[1] ? SHAPE_MISSING : SHAPE_NORMAL,
        1
    );
    foreach (pair.dec[lane])
      if (lanes[lane]) env.lane_llr[lane].hold(pair.dec[lane], pair.dec[lane].length);
    env.submit_pair(pair);
    env.submit_pair(good_pair());
    for (int lane = 0; lane < LANES; lane++) begin
      if (!lanes[lane]) continue;
      while (!env.lane_llr[lane].holding()) env.cycles(1);
      env.cycles(pause);
      env.lane_llr[lane].release_hold();
    end
  endtask

  // Invalid descriptors

  // N out of range, with packets of their own length on each lane, a disabled profile with
  // framing errors that must not be raised, and an S too large, each between good pairs
  task test_invalid();
    int lengths  [4] = '{0, MIN_FRAME - 1, MAX_FRAME + 1, (1 << FRAME_LEN_W) - 1};
    int profile;
    int disabled;
    int length;
    int shorten;
    env.setup_tables(PROFILES - 2);
    random_stalls(20, 4);
    foreach (lengths[n]) begin
      profile = enabled_profile();
      env.submit_pair(env.make_pair(
                      profile,
                      lengths[n],
                      0,
                      CHANNEL_GARBAGE,
                      0.0,
                      SHAPE_ANY,
                      random.between(
                          1, 40
                      ),
                      SHAPE_ANY,
                      1
                      ));
      env.submit_pair(good_pair());
      env.submit_pair(env.make_pair(
                      profile,
                      lengths[n],
                      0,
                      CHANNEL_GARBAGE,
                      0.0,
                      SHAPE_ANY,
                      1,
                      SHAPE_ANY,
                      random.between(
                          MIN_FRAME, 2 * DESKEW_SLACK)
                      ));
      env.submit_pair(good_pair());
      wait_queue_below(4);
    end

    disabled = env.disabled_profile();
    length   = random.between(MIN_FRAME, 200);
    env.submit_pair(env.make_pair(
                    disabled, length, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, length, SHAPE_ANY, length
                    ));
    env.submit_pair(good_pair());
    env.submit_pair(env.make_pair(
                    disabled, length, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 3, SHAPE_ANY, length + 4
                    ));
    env.submit_pair(good_pair());
    env.submit_pair(
        env.make_pair(
        disabled, length, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, length + 1, SHAPE_ANY, length - 1));
    env.submit_pair(good_pair());

    late_error_pair(disabled);
    owed_pairs(1, disabled);
    owed_pairs(0, disabled);
    error_burst(disabled);

    if (has_shortening) begin
      profile = enabled_profile();
      env.frame_size(profile, SIZE_BEATS, length, shorten);
      shorten = tb_profile_info_bits(env.shared.active_bank, profile) *
          (length - tb_profile_memory(env.shared.active_bank, profile)) + 1;
      env.submit_pair(
          env.make_pair(
          profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, length - 2, SHAPE_ANY, length
          ));
      env.submit_pair(good_pair());
    end
  endtask

  // A disabled profile whose lane 1 packet, early, comes after the pair's error frame has left,
  // where the instances let it leave first: its flags must be discarded and must not reach the
  // next pair
  protected task late_error_pair(int disabled);
    tb_bond_pair pair;
    int length = random.between(MIN_FRAME + 8, 120);
    pair = env.make_pair(
        disabled,
        length,
        0,
        CHANNEL_GARBAGE,
        0.0,
        SHAPE_ANY,
        length,
        SHAPE_ANY,
        random.between(
            1, length - 2)
    );
    env.lane_llr[1].hold(pair.dec[1], 0);
    env.submit_pair(pair);
    env.submit_pair(good_pair());
    while (!env.lane_llr[1].holding()) env.cycles(1);
    for (int n = 0; n < 3 * env.pairs.latency_expected && !pair.dec[0].checked; n++) env.cycles(1);
    $display(
        "cycle %0d: the error frame of %s has %s", lane0.cycle, pair.describe(),
        pair.dec[0].checked ? "left before lane 1's packet" : "not left without lane 1's packet");
    env.cycles(random.between(1, 100));
    env.lane_llr[1].release_hold();
    env.submit_pair(good_pair());
    wait_queue_below(4);
  endtask

  // One lane held back at the packet of an N out of range, followed by two disabled profiles
  // with an early and a late packet on that lane. The instances discard the out-of-range pair's
  // zero slot and emit the next error frame, so two error frames leave while the lane lags, but
  // the lane then owes one pair only: the instances start a pair after the previous pair's last
  // slot, which both framers deliver with that pair's flags. The pairs after them have framing
  // errors on both lanes, and their flags must be exact.
  protected task owed_pairs(int lane, int disabled);
    tb_bond_pair errors[3];
    shape_e shapes[LANES] = '{SHAPE_ANY, SHAPE_ANY};
    int args[LANES];
    int profile = enabled_profile();
    int too_long = (1 << FRAME_LEN_W) - 1;
    int length = random.between(MIN_FRAME + 8, 120);
    int left;
    int most = 0;
    args[lane] = random.between(2, 40);
    args[1-lane] = random.between(1, 40);
    errors[0] = env.make_pair(profile, too_long, 0, CHANNEL_GARBAGE, 0.0, shapes[0], args[0],
                              shapes[1], args[1]);
    args[lane] = random.between(1, length - 2);
    args[1-lane] = length;
    errors[1] = env.make_pair(disabled, length, 0, CHANNEL_GARBAGE, 0.0, shapes[0], args[0],
                              shapes[1], args[1]);
    args[lane] = length + random.between(1, 8);
    errors[2] = env.make_pair(disabled, length, 0, CHANNEL_GARBAGE, 0.0, shapes[0], args[0],
                              shapes[1], args[1]);
    env.lane_llr[lane].hold(errors[0].dec[lane], 0);
    foreach (errors[n]) env.submit_pair(errors[n]);
    env.submit_pair(framed_pair(SHAPE_EARLY, SHAPE_MISSING));
    env.submit_pair(framed_pair(SHAPE_MISSING, SHAPE_EARLY));
    shapes[lane]   = SHAPE_EARLY;
    shapes[1-lane] = SHAPE_NORMAL;
    env.submit_pair(framed_pair(shapes[0], shapes[1]));
    env.submit_pair(good_pair());

    while (!env.lane_llr[lane].holding()) env.cycles(1);
    for (int n = 0; n < 3 * env.pairs.latency_expected && !errors[1].dec[0].checked; n++) begin
      if (int'(bond.owed_pairs[lane]) > most) most = int'(bond.owed_pairs[lane]);
      env.cycles(1);
    end
    env.cycles(64);
    if (int'(bond.owed_pairs[lane]) > most) most = int'(bond.owed_pairs[lane]);
    left = 0;
    foreach (errors[n]) left += int'(errors[n].dec[0].checked);
    $display("cycle %0d: %0d error frames left while lane %0d held back, owing at most %0d pairs",
             lane0.cycle, left, lane, most);
    env.cycles(random.between(1, 100));
    env.lane_llr[lane].release_hold();
    wait_queue_below(4);
  endtask

  // A pair of a random enabled profile with the given shapes: early on a random slot, or missing
  // with one to three slots past N - 1
  protected function tb_bond_pair framed_pair(shape_e shape0, shape_e shape1);
    int length;
    int shorten;
    int profile = enabled_profile();
    shape_e shapes[LANES] = '{shape0, shape1};
    int args[LANES];
    env.frame_size(profile, SIZE_BEATS, length, shorten);
    foreach (shapes[lane]) begin
      args[lane] = shapes[lane] == SHAPE_EARLY ? random.between(0, length - 2) :
          shapes[lane] == SHAPE_MISSING ? random.between(1, 3) : 0;
    end
    return env.make_pair(
        profile, length, shorten, CHANNEL_AWGN, 3.5, shapes[0], args[0], shapes[1], args[1]
    );
  endfunction

  // A burst of short pairs, error pairs and early tlasts among them, with both decoder outputs
  // held for a while and then released
  protected task error_burst(int disabled);
    int profile;
    int length;
    int shorten;
    env.dec_out_stall(0, 1);
    env.soft_out_stall(0, 1);
    foreach (env.lane_dec_out[lane]) env.lane_dec_out[lane].stall.paused = 1'b1;
    foreach (env.lane_soft_out[lane]) env.lane_soft_out[lane].stall.paused = 1'b1;
    for (int n = 0; n < 80; n++) begin
      profile = enabled_profile();
      env.frame_size(profile, SIZE_ONE_BEAT, length, shorten);
      case (n % 4)
        0:
        env.submit_pair(
            env.make_pair(
            profile, (1 << FRAME_LEN_W) - 1, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 1, SHAPE_ANY, 1));
        1:
        env.submit_pair(
            env.make_pair(
            disabled, MIN_FRAME, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 2, SHAPE_ANY, MIN_FRAME + 1));
        2:
        env.submit_pair(env.make_pair(
                        profile,
                        length,
                        shorten,
                        CHANNEL_NOISELESS,
                        0.0,
                        SHAPE_EARLY,
                        random.below(
                            length - 1
                        ),
                        SHAPE_NORMAL,
                        0
                        ));
        default:
        env.submit_pair(
            env.make_pair(
            profile, length, shorten, CHANNEL_AWGN, 3.0, SHAPE_NORMAL, 0, SHAPE_MISSING, 1));
      endcase
    end
    env.cycles(3000);
    foreach (env.lane_dec_out[lane]) env.lane_dec_out[lane].stall.paused = 1'b0;
    foreach (env.lane_soft_out[lane]) env.lane_soft_out[lane].stall.paused = 1'b0;
    random_stalls(20, 4);
  endtask

  // Full flag FIFOs

  // Runs of invalid descriptors with N out of range and a one-slot packet on each lane, back to
  // back, then good pairs and one with framing errors on both lanes. The error frames are cheap
  // enough that more pairs than a flag FIFO holds are in flight inside one decoder latency. The
  // first run has exactly FLAG_FIFO_DEPTH invalid pairs, so that a good pair is the next to wait,
  // and the others have more, so that invalid pairs wait too: with every output ready, with
  // dec_out held past the decoder latency and then released, and with each lane late in turn.
  task test_flags_full();
    int count = frames == 0 ? FLAG_FIFO_DEPTH + 6 : frames;
    int latency = env.pairs.latency_expected;
    env.setup_tables(PROFILES - 1);
    env.all_stalls(0, 1);
    flags_full_run("every output ready", FLAG_FIFO_DEPTH, 0, 0, 0);
    flags_full_run("every output ready", count, 0, 0, 0);
    flags_full_run("dec_out held", count, 3 * latency, 0, 0);
    flags_full_run("lane 1 late", count, 0, 0, 2 * latency);
    flags_full_run("lane 0 late", count, 0, 1, DESKEW_SLACK / 2);
  endtask

  // One run: dec_out held for hold cycles after the pairs are queued, or the lane behind the
  // lane ahead started late cycles after it. Every pair must leave and be checked.
  protected task flags_full_run(string name, int invalid, int hold, int ahead, int late);
    localparam int GOOD = 5;
    int lengths[4] = '{0, MIN_FRAME - 1, MAX_FRAME + 1, (1 << FRAME_LEN_W) - 1};
    int errors = env.pairs.error_pairs;
    int decoded = env.pairs.decoded_pairs;
    int most[LANES] = '{0, 0};
    int profile;
    int length;
    bit done = 1'b0;
    $display("cycle %0d: %s: %0d invalid pairs, then %0d good pairs and a framing error pair",
             lane0.cycle, name, invalid, GOOD);

    // Pairs, held outputs and late lanes
    fork
      begin
        if (hold > 0) foreach (env.lane_dec_out[lane]) env.lane_dec_out[lane].stall.paused = 1'b1;
        if (late > 0) env.pause_lanes(1'b1);
        for (int n = 0; n < invalid; n++) begin
          profile = enabled_profile();
          length  = lengths[random.below(4)];
          env.submit_pair(env.make_pair(
                          profile, length, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 1, SHAPE_ANY, 1));
        end
        for (int n = 0; n < GOOD; n++) begin
          if (n == GOOD - 2) env.submit_pair(framed_pair(SHAPE_EARLY, SHAPE_MISSING));
          env.submit_pair(good_pair(-1, env.random_size()));
        end
        if (hold > 0) begin
          env.cycles(hold);
          foreach (env.lane_dec_out[lane]) env.lane_dec_out[lane].stall.paused = 1'b0;
        end
        if (late > 0) env.skew_lanes(ahead, late);
        env.drain();
        done = 1'b1;
      end
      while (!done) begin
        foreach (most[lane])
        if (int'(bond.flag_pairs[lane]) > most[lane]) most[lane] = int'(bond.flag_pairs[lane]);
        env.cycles(1);
      end
    join

    // Every pair out
    $display(
        "cycle %0d: %s: flag FIFOs held at most %0d and %0d pairs, %0d error pairs and %0d decoded pairs checked",
        lane0.cycle, name, most[0], most[1], env.pairs.error_pairs - errors,
        env.pairs.decoded_pairs - decoded);
    if (env.pairs.error_pairs - errors != invalid || env.pairs.decoded_pairs - decoded != GOOD + 1)
      env.shared.error($sformatf(
                       "%s: %0d error pairs and %0d decoded pairs checked, %0d and %0d sent",
                       name,
                       env.pairs.error_pairs - errors,
                       env.pairs.decoded_pairs - decoded,
                       invalid,
                       GOOD + 1
                       ));
    env.check_counters();
  endtask

  // Latency

  // Pairs of every profile and size with both lanes continuous and no skew, queued ahead: each
  // must leave exactly L_bond cycles after its last slot pair
  task test_latency();
    int entries  [PROFILES];
    int next = 0;
    int sent;
    int checked;
    env.all_stalls(0, 1);
    while (next < env.usable.size()) begin
      for (int p = 0; p < PROFILES; p++) begin
        entries[p] = next < env.usable.size() ? env.usable[next] : -1;
        next++;
      end
      env.load_bank(entries);
      env.commit();
      checked = env.pairs.latency_checked;
      sent = 0;
      env.pairs.latency_check = 1'b1;
      env.pause_lanes(1'b1);
      for (int p = 0; p < PROFILES; p++) begin
        if (tb_profile_enabled(env.shared.active_bank, p) == 0) continue;
        for (int size = SIZE_TAIL_ONLY; size <= SIZE_BEATS; size++) begin
          env.submit_pair(good_pair(p, size_e'(size)));
          sent++;
        end
      end
      env.cycles(64);
      env.pause_lanes(1'b0);
      env.drain();
      env.pairs.latency_check = 1'b0;
      if (env.pairs.latency_checked - checked != sent)
        env.shared.error($sformatf(
                         "latency: only %0d of %0d pairs had both lanes continuous",
                         env.pairs.latency_checked - checked,
                         sent
                         ));
    end
  endtask

  // Input utilization and latency with back-to-back 256-slot pairs of random profiles

  task test_throughput();
    localparam int unsigned LENGTH = 256;
    real utilization;
    longint unsigned span;
    channel_e channel;
    if (frames == 0) frames = 12;
    env.setup_tables(PROFILES);
    env.all_stalls(0, 1);
    env.pause_lanes(1'b1);
    foreach (env.lane_info[lane]) env.lane_info[lane].stall.paused = 1'b1;
    for (int n = 0; n < frames; n++) begin
      channel = random.chance(50) ? CHANNEL_AWGN : CHANNEL_NOISELESS;
      env.submit_pair(env.make_pair(enabled_profile(), LENGTH, 0, channel, 3.5));
      env.submit_enc_pair(env.make_enc_pair(enabled_profile(), LENGTH, 0, SHAPE_NORMAL, 0));
    end
    env.cycles(64);
    bond.clear_pair_slots = 1'b1;
    env.cycles(1);
    bond.clear_pair_slots   = 1'b0;
    env.pairs.latency_check = 1'b1;
    env.pause_lanes(1'b0);
    foreach (env.lane_info[lane]) env.lane_info[lane].stall.paused = 1'b0;
    env.drain();
    env.pairs.latency_check = 1'b0;

    span = bond.pair_last - bond.pair_first + 1;
    utilization = real'(bond.pair_slots) / real'(span);
    $display("input: %0d slot pairs taken by u_lane0 in %0d cycles, utilization %.2f%%",
             bond.pair_slots, span, 100.0 * utilization);
    if (bond.pair_slots != longint'(frames) * LENGTH)
      env.shared.error($sformatf(
                       "input: %0d slot pairs taken, %0d sent", bond.pair_slots, frames * LENGTH));
    if (utilization < 0.98)
      env.shared.error($sformatf("input utilization %.2f%% is below 98%%", 100.0 * utilization));
    if (env.pairs.latency_checked != frames)
      env.shared.error($sformatf(
                       "latency: %0d of %0d pairs checked", env.pairs.latency_checked, frames));
  endtask

  // Control outputs after the first reset

  // Every tready, tvalid and tlast output, pready, pslverr and irq must be 0 or 1 in each cycle
  // from the release of the first reset on, with the block started from unknown values
  task test_xstart();
    localparam int unsigned CONTROLS = 16;
    string names[CONTROLS] = '{
        "dec_desc_tready",
        "llr0_tready",
        "llr1_tready",
        "dec_out_tvalid",
        "dec_out_tlast",
        "soft_out_tvalid",
        "soft_out_tlast",
        "enc_desc_tready",
        "enc_in_tready",
        "enc_out0_tvalid",
        "enc_out0_tlast",
        "enc_out1_tvalid",
        "enc_out1_tlast",
        "pready",
        "pslverr",
        "irq"
    };
    logic controls[CONTROLS];
    logic [CONTROLS-1:0] unknown_bits;
    logic [CONTROLS-1:0] shown_bits = '0;
    string listed;
    int count = frames == 0 ? 64 : frames;
    int unknown = 0;
    for (int n = 0; n < count; n++) begin
      controls = '{
          lane0.dec_desc_tready,
          lane0.llr_tready,
          lane1.llr_tready,
          bond.dec_out_tvalid,
          bond.dec_out_tlast,
          bond.soft_out_tvalid,
          bond.soft_out_tlast,
          lane0.enc_desc_tready,
          bond.enc_in_tready,
          lane0.enc_out_tvalid,
          lane0.enc_out_tlast,
          lane1.enc_out_tvalid,
          lane1.enc_out_tlast,
          lane0.pready,
          lane0.pslverr,
          lane0.irq
      };
      foreach (controls[c]) unknown_bits[c] = $isunknown(controls[c]);
      if (unknown_bits != '0) unknown++;

      // Listed whenever the set of unknown outputs changes
      if (unknown_bits != shown_bits) begin
        listed = "";
        foreach (controls[c]) if (unknown_bits[c]) listed = {listed, " ", names[c]};
        $display("cycle %0d after reset: unknown:%s", n, unknown_bits == '0 ? " none" : listed);
      end
      shown_bits = unknown_bits;
      env.cycles(1);
    end
    if (unknown > 0)
      env.shared.error(
          $sformatf("a control output is unknown in %0d of %0d cycles after reset", unknown, count
          ));
    else $display("control outputs known in each of %0d cycles after reset", count);

    // Registers of both instances and of the shell, then pairs through both lanes
    env.check_register(ADDR_ID, ID_VALUE, "ID");
    env.check_register(ADDR_STATUS, '0, "STATUS");
    env.check_at(env.lane_address(1, ADDR_ID), ID_VALUE, "lane 1's ID");
    env.check_at(ADDR_SHELL_STATUS, '0, "SHELL_STATUS");
    env.setup_tables(PROFILES - 1);
    for (int n = 0; n < 2; n++) begin
      env.submit_pair(good_pair());
      env.submit_enc_pair(env.random_enc_pair(env.random_size()));
    end
  endtask
endclass
