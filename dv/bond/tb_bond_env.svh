// Environment of the bonded block. Each lane has the single-instance testbench's components on
// its own view of the block, the base class's being lane 0's. A stream that both lanes share has
// one component per lane with the same random draws, so that both take the same transfers, and
// only lane 0's drives the block.
class tb_bond_env extends tb_env;
  virtual tb_fec_if lane_bus[LANES];
  virtual tb_bond_if bond;

  tb_bond_apb_driver bond_apb;
  tb_llr_driver lane_llr[LANES];
  tb_info_driver lane_info[LANES];
  tb_scoreboard lane_board[LANES];
  tb_dec_monitor lane_dec_out[LANES];
  tb_soft_monitor lane_soft_out[LANES];
  tb_bond_enc_monitor lane_enc_out[LANES];
  tb_bond_scoreboard pairs;
  tb_bond_regs_model regs;
  tb_bond_cover points;

  // Cycles in which a lane offered a slot and saw tready low, since the last clear
  longint unsigned llr_held[LANES];

  function new(virtual tb_fec_if lane0, virtual tb_fec_if lane1, virtual tb_bond_if bond,
               longint unsigned seed);
    longint unsigned mirror;
    tb_random draws;
    super.new(lane0, seed);
    this.bond = bond;
    lane_bus[0] = lane0;
    lane_bus[1] = lane1;
    bond_apb = new(lane0, bond, shared, random.split());
    apb = bond_apb;
    lane_board[0] = board;
    lane_board[1] = new(lane1, shared);
    lane_llr[0] = llr;
    lane_llr[1] = new(lane1, shared, random.split());

    mirror = random.next();
    for (int lane = 0; lane < LANES; lane++) begin
      draws = new(mirror);
      lane_info[lane] = new(lane_bus[lane], shared, draws);
      draws = new(mirror + 1);
      lane_dec_out[lane] = new(lane_bus[lane], shared, lane_board[lane], draws);
      draws = new(mirror + 2);
      lane_soft_out[lane] = new(lane_bus[lane], shared, lane_board[lane], draws);
      lane_enc_out[lane] = new(lane_bus[lane], shared, lane_board[lane], random.split());
    end
    info = lane_info[0];
    dec_out = lane_dec_out[0];
    soft_out = lane_soft_out[0];
    enc_out = lane_enc_out[0];
    regs = new();
    pairs = new(lane0, bond, shared, lane_board, regs);
    points = new(this);
  endfunction

  task start(int unsigned reset_length = 8);
    shared.hold = 1'b1;
    bus.rst_n <= 1'b0;
    bus.psel <= 1'b0;
    bus.penable <= 1'b0;
    bus.dec_desc_tvalid <= 1'b0;
    bus.enc_desc_tvalid <= 1'b0;
    foreach (lane_bus[lane]) begin
      lane_bus[lane].llr_tvalid <= 1'b0;
      lane_bus[lane].enc_in_tvalid <= 1'b0;
      lane_bus[lane].enc_in_tlast <= 1'b0;
      lane_bus[lane].enc_in_tdata <= '0;
      lane_bus[lane].dec_out_tready <= 1'b0;
      lane_bus[lane].soft_out_tready <= 1'b0;
      lane_bus[lane].enc_out_tready <= 1'b0;
    end
    irq_enable = irq_enable_reset();
    pairs.latency_expected = tb_bond_pair_latency();
    fork
      bond_apb.run();
      dec_desc.run();
      lane_llr[0].run();
      lane_llr[1].run();
      lane_dec_out[0].run();
      lane_dec_out[1].run();
      lane_soft_out[0].run();
      lane_soft_out[1].run();
      pairs.run();
      bond_watchdog();
      count_llr_held();
      sample_cover();
    join_none
    if (shared.has_encoder) begin
      fork
        enc_desc.run();
        lane_info[0].run();
        lane_info[1].run();
        lane_enc_out[0].run();
        lane_enc_out[1].run();
      join_none
    end else begin
      fork
        absent_encoder_run();
        lane_enc_out[1].run();
      join_none
    end
    reset(reset_length, 1'b0);
  endtask

  // Reset

  // Pairs in flight are dropped and every driver is flushed. With first_access set, every input
  // port gets a transfer in the first cycle after reset.
  task reset(int unsigned length, bit first_access = 1'b0);
    @(negedge bus.clk);
    while (!apb.idle()) @(negedge bus.clk);
    shared.hold = 1'b1;
    @(posedge bus.clk);
    bus.rst_n <= 1'b0;
    repeat (length) @(negedge bus.clk);

    foreach (lane_board[lane]) lane_board[lane].flush();
    foreach (lane_enc_out[lane]) lane_enc_out[lane].lenient = 1'b0;
    pairs.flush();
    regs.reset();
    tb_table_reset();
    shared.active_bank = 0;
    shared.restrict_profiles = 1'b0;
    irq_enable = irq_enable_reset();
    foreach (committed_image[b, p]) begin
      written_image[b][p]   = -1;
      committed_image[b][p] = -1;
    end
    if (first_access) queue_first_pairs();

    shared.hold = 1'b0;
    @(posedge bus.clk);
    bus.rst_n <= 1'b1;
    @(negedge bus.clk);
  endtask

  // Every profile is disabled after reset, so both descriptors are invalid
  protected function void queue_first_pairs();
    first_read = new();
    first_read.write = 1'b0;
    first_read.address = ADDR_STATUS;
    apb.request(first_read);
    submit_pair(make_pair(
                random.below(PROFILES), 64, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 2, SHAPE_ANY, 3));
    submit_enc_pair(make_enc_pair(random.below(PROFILES), 64, 0, SHAPE_ANY, 1));
  endfunction

  // Registers at the block's 14-bit address

  task write_at(logic [BOND_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data,
                logic [3:0] strobe = 4'hf, bit expect_error = 1'b0);
    bit error;
    bond_apb.write_at(address, data, strobe, error);
    if (error !== expect_error)
      shared.error($sformatf(
                   "APB write of 0x%08h to 0x%04h: PSLVERR expected %b seen %b",
                   data,
                   address,
                   expect_error,
                   error
                   ));
  endtask

  task read_at(logic [BOND_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
               input bit expect_error = 1'b0);
    bit error;
    bond_apb.read_at(address, data, error);
    if (error !== expect_error)
      shared.error($sformatf(
                   "APB read of 0x%04h: PSLVERR expected %b seen %b", address, expect_error, error
                   ));
    if (error && data !== '0)
      shared.error($sformatf("APB read of 0x%04h returned PSLVERR with data 0x%08h", address, data
                   ));
  endtask

  task check_at(logic [BOND_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] expected, string name,
                logic [APB_DATA_W-1:0] mask = '1, bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] data;
    read_at(address, data, expect_error);
    if ((data & mask) !== (expected & mask))
      shared.error($sformatf(
                   "%s (0x%04h): expected 0x%08h seen 0x%08h (mask 0x%08h)",
                   name,
                   address,
                   expected,
                   data,
                   mask
                   ));
  endtask

  // Address of an instance register in a lane's window
  function logic [BOND_ADDR_W-1:0] lane_address(int lane, logic [APB_ADDR_W-1:0] offset);
    return (lane == 0 ? WINDOW_LANE0 : WINDOW_LANE1) | BOND_ADDR_W'(offset);
  endfunction

  // Pairs

  // A decoder pair: one descriptor, and on each lane LLRs of its own from the same channel with
  // its own framing case (the arg of tb_dec_packet)
  function tb_bond_pair make_pair(int profile, int length, int shorten, channel_e channel,
                                  real ebn0 = 0.0, shape_e shape0 = SHAPE_NORMAL, int arg0 = 0,
                                  shape_e shape1 = SHAPE_NORMAL, int arg1 = 0);
    tb_bond_pair pair = new();
    int tag = next_tag;
    pair.shape = '{shape0, shape1};
    pair.arg   = '{arg0, arg1};
    for (int lane = 0; lane < LANES; lane++) begin
      next_tag = tag;
      pair.dec[lane] =
          make_dec(profile, length, shorten, channel, ebn0, pair.shape[lane], pair.arg[lane]);
    end
    finish_pair(pair);
    return pair;
  endfunction

  // Each lane's prediction becomes what its framer and its instance make of its packet, and the
  // lanes' statuses get their flags
  function void finish_pair(tb_bond_pair pair);
    bit [BOND_DEC_USER_W-1:0] user;
    int check;
    foreach (pair.dec[lane]) begin
      check = tb_bond_lane_finish(pair.dec[lane].id, pair.flags[lane]);
      if (check == 1)
        shared.error($sformatf(
                     "testbench: the lane %0d packet of %s does not end where the framer ends it",
                     lane,
                     pair.describe()
                     ));
      else if (check != 0)
        shared.error($sformatf(
                     "model: the framer and the single instance's rules disagree on lane %0d of %s",
                     lane,
                     pair.describe()
                     ));
      refresh_job(pair.dec[lane]);
    end
    tb_bond_pair_user(pair.dec[0].id, pair.dec[1].id, user);
    pair.user = user;
    pair.dec[0].user = user[DEC_USER_W-1:0];
    pair.dec[1].user = user[2*DEC_USER_W-1:DEC_USER_W];
  endfunction

  // The job's fields after the shell model replaced its prediction
  protected function void refresh_job(tb_dec_job job);
    job.flags = tb_dec_flags(job.id);
    job.last_slot = tb_dec_last_slot(job.id);
    job.user_bits = tb_dec_user_bits(job.id);
    job.beats = job.user_bits > BEAT_W ? (job.user_bits + BEAT_W - 1) / BEAT_W : 1;
    job.corrected_ones = longint'(tb_dec_corrected(job.id, 0));
    job.corrected_zeros = longint'(tb_dec_corrected(job.id, 1));
    job.stages = tb_dec_stages(job.id);
    job.settled = tb_dec_settled(job.id);
  endfunction

  function void submit_pair(tb_bond_pair pair);
    foreach (pair.dec[lane]) begin
      lane_board[lane].expect_dec(pair.dec[lane]);
      lane_llr[lane].push(pair.dec[lane]);
    end
    dec_desc.push(pair.dec[0]);
    pairs.expect_pair(pair);
  endfunction

  // An encoder pair: one descriptor and one packet on enc_in, each lane with its own information
  function tb_bond_pair make_enc_pair(int profile, int length, int shorten, shape_e shape, int arg,
                                      bit ones = 1'b0);
    tb_bond_pair pair = new();
    int tag = next_tag;
    pair.encoder = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      next_tag = tag;
      pair.enc[lane] = make_enc(profile, length, shorten, shape, arg, ones);
      pair.shape[lane] = shape;
      pair.arg[lane] = arg;
    end
    return pair;
  endfunction

  function void submit_enc_pair(tb_bond_pair pair);
    if (!shared.has_encoder) begin
      foreach (pair.enc[lane]) submit_enc(pair.enc[lane]);
      return;
    end
    foreach (pair.enc[lane]) begin
      lane_board[lane].expect_enc(pair.enc[lane]);
      lane_info[lane].push(pair.enc[lane]);
    end
    enc_desc.push(pair.enc[0]);
  endfunction

  // A random decoder pair of a valid descriptor, or with the given chance an error case: an
  // invalid descriptor, or an early or a late tlast on lane 0, lane 1 or both
  function tb_bond_pair random_pair(size_e size, int error_percent = 0);
    int profile;
    int length;
    int shorten;
    real ebn0;
    channel_e channel;
    shape_e shapes[LANES];
    int args[LANES];
    int draw;
    int lanes;
    profile = pick_profile();
    if (profile < 0) return null;
    frame_size(profile, size, length, shorten);
    channel = random_channel(ebn0);
    draw = random.below(100);
    if (draw < error_percent / 3) begin
      invalid_descriptor(profile, length, shorten);
      return make_pair(
          profile,
          length,
          shorten,
          CHANNEL_GARBAGE,
          0.0,
          SHAPE_ANY,
          random.between(
              1, 5
          ),
          SHAPE_ANY,
          random.between(
              1, 5)
      );
    end

    // Lanes with a framing error: bit 0 for lane 0, bit 1 for lane 1
    lanes = draw < error_percent ? random.between(1, 3) : 0;
    foreach (shapes[lane]) begin
      shapes[lane] = SHAPE_NORMAL;
      args[lane]   = 0;
      if (!lanes[lane]) continue;
      if (random.chance(50)) begin
        shapes[lane] = SHAPE_EARLY;
        args[lane]   = random.between(0, length - 2);
      end else begin
        shapes[lane] = SHAPE_MISSING;
        args[lane]   = random.between(1, 4);
      end
    end
    return make_pair(
        profile, length, shorten, channel, ebn0, shapes[0], args[0], shapes[1], args[1]
    );
  endfunction

  // A random encoder pair: lane 1's frame has lane 0's descriptor and packet shape
  function tb_bond_pair random_enc_pair(size_e size, int error_percent = 0);
    tb_bond_pair pair;
    tb_enc_job   first;
    first = random_enc(size, error_percent);
    if (first == null) return null;
    pair = new();
    pair.encoder = 1'b1;
    pair.enc[0] = first;
    next_tag = first.tag;
    pair.enc[1] =
        make_enc(first.profile, first.length, first.shorten, enc_shape(first), enc_arg(first));
    foreach (pair.enc[lane]) begin
      pair.shape[lane] = enc_shape(first);
      pair.arg[lane]   = enc_arg(first);
    end
    return pair;
  endfunction

  // Shape and arg of tb_enc_packet that gave a job its beats
  protected function shape_e enc_shape(tb_enc_job job);
    if (!job.valid()) return SHAPE_ANY;
    if (job.early()) return SHAPE_EARLY;
    if (job.missing()) return SHAPE_MISSING;
    return SHAPE_NORMAL;
  endfunction

  protected function int enc_arg(tb_enc_job job);
    int needed = job.user_bits > BEAT_W ? (job.user_bits + BEAT_W - 1) / BEAT_W : 1;
    if (!job.valid() || job.early()) return job.beats;
    if (job.missing()) return job.beats - needed;
    return 0;
  endfunction

  // Lane skew and stalls

  // The lane behind starts slots cycles after the lane ahead, so that with both lanes continuous
  // and both instances ready the lane ahead stays that many slots ahead
  task skew_lanes(int ahead, int slots);
    lane_llr[1-ahead].stall.paused = 1'b1;
    lane_llr[ahead].stall.paused   = 1'b0;
    cycles(slots);
    lane_llr[1-ahead].stall.paused = 1'b0;
  endtask

  function void pause_lanes(bit paused);
    foreach (lane_llr[lane]) lane_llr[lane].stall.paused = paused;
  endfunction

  function void llr_stall(int lane, int unsigned percent, int unsigned longest);
    lane_llr[lane].stall.set(percent, longest);
  endfunction

  function void enc_out_stall(int lane, int unsigned percent, int unsigned longest);
    lane_enc_out[lane].stall.set(percent, longest);
  endfunction

  // The shared streams: both lanes' components get the same setting
  function void dec_out_stall(int unsigned percent, int unsigned longest);
    foreach (lane_dec_out[lane]) lane_dec_out[lane].stall.set(percent, longest);
  endfunction

  function void soft_out_stall(int unsigned percent, int unsigned longest);
    foreach (lane_soft_out[lane]) lane_soft_out[lane].stall.set(percent, longest);
  endfunction

  function void enc_in_stall(int unsigned percent, int unsigned longest);
    foreach (lane_info[lane]) lane_info[lane].stall.set(percent, longest);
  endfunction

  function void all_stalls(int unsigned percent, int unsigned longest);
    dec_desc.stall.set(percent, longest);
    enc_desc.stall.set(percent, longest);
    foreach (lane_llr[lane]) llr_stall(lane, percent, longest);
    foreach (lane_enc_out[lane]) enc_out_stall(lane, percent, longest);
    dec_out_stall(percent, longest);
    soft_out_stall(percent, longest);
    enc_in_stall(percent, longest);
  endfunction

  function void clear_llr_held();
    foreach (llr_held[lane]) llr_held[lane] = 0;
  endfunction

  protected task count_llr_held();
    forever begin
      @(posedge bus.clk);
      foreach (lane_bus[lane])
      if (lane_bus[lane].llr_tvalid === 1'b1 && lane_bus[lane].llr_tready !== 1'b1)
        llr_held[lane]++;
    end
  endtask

  // After a lockstep fault the outputs are undefined until reset: every beat and coded slot is
  // taken unchecked
  function void stop_checking();
    pairs.stop_checking();
    foreach (lane_enc_out[lane]) begin
      lane_enc_out[lane].lenient = 1'b1;
      lane_board[lane].enc_expected.delete();
    end
  endfunction

  protected task sample_cover();
    forever begin
      @(posedge bus.clk);
      points.sample();
    end
  endtask

  // Completion

  function bit idle();
    bit lanes_idle = 1'b1;
    foreach (lane_board[lane])
    lanes_idle &= lane_llr[lane].idle() && lane_info[lane].idle() && lane_board[lane].idle();
    return lanes_idle && apb.idle() && dec_desc.idle() && enc_desc.idle() && pairs.idle();
  endfunction

  function string progress();
    return $sformatf(
        "waiting: decoder descriptors %0d, LLR frames %0d and %0d, encoder descriptors %0d, info frames %0d, pairs %0d, decoded frames %0d and %0d, soft frames %0d and %0d, coded frames %0d and %0d",
        dec_desc.waiting(),
        lane_llr[0].waiting(),
        lane_llr[1].waiting(),
        enc_desc.waiting(),
        lane_info[0].waiting(),
        pairs.pairs.size(),
        lane_board[0].dec_expected.size(),
        lane_board[1].dec_expected.size(),
        lane_board[0].soft_expected.size(),
        lane_board[1].soft_expected.size(),
        lane_board[0].enc_expected.size(),
        lane_board[1].enc_expected.size()
    );
  endfunction

  task drain(longint unsigned limit = 400_000);
    longint unsigned start = bus.cycle;
    while (!idle()) begin
      @(negedge bus.clk);
      if (bus.cycle - start > limit) begin
        shared.error($sformatf("drain: not finished after %0d cycles; %s", limit, progress()));
        if (pairs.pairs.size() > 0)
          shared.error(
              $sformatf(
              "next pair: %s, %0d beats seen", pairs.pairs[0].describe(), pairs.pairs[0].beats_seen
              ));
        return;
      end
    end
    cycles(64);
  endtask

  protected task bond_watchdog();
    forever begin
      @(negedge bus.clk);
      if (bus.cycle > cycle_limit) begin
        shared.error($sformatf("watchdog: cycle limit %0d reached; %s", cycle_limit, progress()));
        report();
        $finish;
      end
      if (!idle() && !shared.hold && bus.cycle - shared.last_activity > quiet_limit) begin
        shared.error($sformatf("watchdog: no transfer for %0d cycles; %s", quiet_limit, progress()
                     ));
        report();
        $finish;
      end
    end
  endtask

  // Each lane's counters, ECC registers and interrupt status in its own window, then the shell
  // counters and interrupt status; both are cleared afterwards
  task check_counters();
    logic [ APB_DATA_W-1:0] data;
    logic [ APB_DATA_W-1:0] expected;
    bit   [IRQ_SOURCES-1:0] commits;

    // Commits are seen by both lanes, and followed on lane 0's scoreboard
    commits = '0;
    commits[IRQ_COMMIT_DONE] = lane_board[0].irq_expected[IRQ_COMMIT_DONE];
    commits[IRQ_COMMIT_FAIL] = lane_board[0].irq_expected[IRQ_COMMIT_FAIL];
    lane_board[1].irq_expected |= commits;

    foreach (lane_board[lane]) begin
      for (int n = 0; n < COUNTERS; n++) begin
        expected = saturated(lane_board[lane].counters[n]);
        check_at(lane_address(lane, APB_ADDR_W'(ADDR_COUNTERS + 4 * n)),
                 shared.has_statistics ? expected : '0, $sformatf(
                 "lane %0d %s", lane, counter_name(n)), '1, !shared.has_statistics);
      end
      if (shared.has_ecc) begin
        check_at(lane_address(lane, ADDR_ECC_CORRECTED), saturated(lane_board[lane].ecc_corrected),
                 $sformatf("lane %0d ECC_CORRECTED", lane));
        check_at(lane_address(lane, ADDR_ECC_UNCORRECT), saturated(lane_board[lane].ecc_uncorrect),
                 $sformatf("lane %0d ECC_UNCORRECT", lane));
      end
      check_at(lane_address(lane, ADDR_IRQ_STATUS), APB_DATA_W'(lane_board[lane].irq_expected),
               $sformatf("lane %0d IRQ_STATUS", lane),
               ~APB_DATA_W'(lane_board[lane].irq_uncertain));
    end
    check_shell_counters();

    // Clear every source, through the lanes' windows and the shell's
    foreach (lane_board[lane]) begin
      write_at(lane_address(lane, ADDR_IRQ_STATUS), '1);
      lane_board[lane].irq_expected  = '0;
      lane_board[lane].irq_uncertain = '0;
    end
    write_at(ADDR_SHELL_IRQ_STATUS, '1);
    pairs.shell_irq_expected = '0;
    check_at(BOND_ADDR_W'(ADDR_IRQ_STATUS), '0, "broadcast IRQ_STATUS after clearing");
    check_at(ADDR_SHELL_IRQ_STATUS, '0, "SHELL_IRQ_STATUS after clearing");
    cycles(2);
    if (bus.irq !== 1'b0) shared.error("irq still high after every interrupt source was cleared");
  endtask

  // The shell's flag counters and interrupt sources, and irq against them
  task check_shell_counters();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] enable;
    string names[SHELL_COUNTERS] = '{
        "LANE0_EARLY",
        "LANE0_MISSING",
        "LANE1_EARLY",
        "LANE1_MISSING"
    };
    for (int n = 0; n < SHELL_COUNTERS; n++)
      check_at(ADDR_SHELL_LANE0_EARLY + BOND_ADDR_W'(4 * n), shared.has_statistics ? saturated(
               pairs.shell_counters[n]) : '0, names[n], '1, !shared.has_statistics);
    read_at(ADDR_SHELL_IRQ_STATUS, data);
    if (data !== APB_DATA_W'(pairs.shell_irq_expected))
      shared.error($sformatf(
                   "SHELL_IRQ_STATUS: expected 0x%02h seen 0x%02h", pairs.shell_irq_expected, data
                   ));
    read_at(ADDR_SHELL_IRQ_ENABLE, enable);
    if (|(data & enable) && bus.irq !== 1'b1)
      shared.error($sformatf(
                   "irq is %b with SHELL_IRQ_STATUS 0x%02h and SHELL_IRQ_ENABLE 0x%02h",
                   bus.irq,
                   data,
                   enable
                   ));
  endtask

  function void report();
    foreach (lane_board[lane]) begin
      tb_scoreboard lane_scores = lane_board[lane];
      $display(
          "lane %0d: %0d frames decoded (%0d uncorrectable, %0d noiseless checked against their source), %0d error frames, %0d coded, %0d soft frames",
          lane, lane_scores.dec_frames, lane_scores.dec_uncorrectable, lane_scores.dec_exact,
          lane_scores.dec_error_frames, lane_scores.enc_frames, lane_scores.soft_frames);
    end
    $display("pairs: %0d decoded, %0d error pairs, flags written on lane 0 %0d and lane 1 %0d",
             pairs.decoded_pairs, pairs.error_pairs, pairs.flagged_lanes[0],
             pairs.flagged_lanes[1]);
    $display("framing errors: %0d pairs on lane 0 alone, %0d on lane 1 alone, %0d on both",
             pairs.framing_alone[0], pairs.framing_alone[1], pairs.framing_both);
    if (pairs.lenient_pairs > 0 || lane_enc_out[0].lenient_slots + lane_enc_out[1].lenient_slots > 0)
      $display(
          "after a lockstep fault: %0d pairs and %0d coded slots taken unchecked",
          pairs.lenient_pairs,
          lane_enc_out[0].lenient_slots + lane_enc_out[1].lenient_slots
      );
    if (pairs.latency_checked > 0)
      $display(
          "latency: %0d pairs checked, %0d to %0d cycles, L_bond %0d, %0d failed",
          pairs.latency_checked,
          pairs.latency_min,
          pairs.latency_max,
          pairs.latency_expected,
          pairs.latency_failed
      );
    if (withheld_encoder_frames > 0)
      $display(
          "encoder frames not sent to a build without the encoder: %0d", withheld_encoder_frames
      );
    $display("APB: %0d transfers, at most %0d wait states", apb.transfers, apb.most_wait_states);
    points.report();
    if (shared.errors == 0 && assertion_failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors, %0d assertion failures", shared.errors, assertion_failures);
    end
  endfunction

  task finish();
    drain();
    check_counters();
    report();
  endtask
endclass
