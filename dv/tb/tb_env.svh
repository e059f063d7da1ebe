// Components, register access and frame generation shared by the tests
class tb_env;
  virtual tb_fec_if bus;
  tb_shared shared;
  tb_random random;
  tb_apb_driver apb;
  tb_desc_driver dec_desc;
  tb_desc_driver enc_desc;
  tb_llr_driver llr;
  tb_info_driver info;
  tb_dec_monitor dec_out;
  tb_enc_monitor enc_out;
  tb_soft_monitor soft_out;
  tb_scoreboard board;
  tb_coverage coverage;

  // Profile images, and the image behind every table entry (-1 for a disabled entry). An
  // irregular image has absent entries.
  int usable[$];
  int irregular[$];
  int regular[$];
  protected int thinned;
  protected bit thinned_made;
  int written_image[BANKS][PROFILES];
  int committed_image[BANKS][PROFILES];
  logic [APB_DATA_W-1:0] irq_enable;

  // Frame generation
  int next_tag;
  int longest_frame;
  real ebn0_low;
  real ebn0_high;
  int noisy_percent;

  // Watchdog
  longint unsigned cycle_limit;
  longint unsigned quiet_limit;

  // Register read in the first cycle after a reset
  tb_apb_request first_read;

  // Encoder frames that a test made for a build without the encoder
  int withheld_encoder_frames;

  function new(virtual tb_fec_if bus, longint unsigned seed);
    this.bus = bus;
    shared = new(bus);
    random = new(seed);
    apb = new(bus, shared, random.split());
    dec_desc = new(bus, shared, 1'b1, random.split());
    enc_desc = new(bus, shared, 1'b0, random.split());
    llr = new(bus, shared, random.split());
    info = new(bus, shared, random.split());
    board = new(bus, shared);
    dec_out = new(bus, shared, board, random.split());
    enc_out = new(bus, shared, board, random.split());
    soft_out = new(bus, shared, board, random.split());
    coverage = new(bus, shared, board);
    longest_frame = 300;
    ebn0_low = 1.5;
    ebn0_high = 4.5;
    noisy_percent = 50;
    cycle_limit = 2_000_000;
    quiet_limit = 20_000;
    foreach (written_image[b, p]) begin
      written_image[b][p]   = -1;
      committed_image[b][p] = -1;
    end
  endfunction

  // Profile images of the build; an image that breaks a rule cannot be used
  function bit load_images(string list_path);
    int count;
`ifdef HV_LAYOUT
    tb_model_init(1);
`else
    tb_model_init(0);
`endif
    tb_model_shortening(int'(shared.has_shortening));
    count = tb_images_load(list_path);
    if (count <= 0) begin
      shared.error($sformatf("no profile images from %s", list_path));
      return 1'b0;
    end
    for (int image = 0; image < count; image++) begin
      string name = tb_image_name(image);
      int rule = tb_image_rule(image);
      if (rule != 0 || tb_image_enabled(image) == 0) begin
        shared.error($sformatf("profile image %s breaks rule %0d or is disabled", name, rule));
        continue;
      end
      usable.push_back(image);
      if (tb_image_absent(image) > 0) irregular.push_back(image);
      else regular.push_back(image);
    end
    $display("profile images: %0d, %0d of them irregular", usable.size(), irregular.size());
    return usable.size() > 0;
  endfunction

  task start(int unsigned reset_length = 8);
    shared.hold = 1'b1;
    bus.rst_n <= 1'b0;
    bus.psel <= 1'b0;
    bus.penable <= 1'b0;
    bus.dec_desc_tvalid <= 1'b0;
    bus.llr_tvalid <= 1'b0;
    bus.enc_desc_tvalid <= 1'b0;
    bus.enc_in_tvalid <= 1'b0;
    bus.dec_out_tready <= 1'b0;
    bus.soft_out_tready <= 1'b0;
    bus.enc_out_tready <= 1'b0;
    irq_enable = irq_enable_reset();
    fork
      apb.run();
      dec_desc.run();
      llr.run();
      dec_out.run();
      soft_out.run();
      watchdog();
      coverage.run();
      loopback_run();
    join_none
    if (shared.has_encoder) begin
      fork
        enc_desc.run();
        info.run();
        enc_out.run();
      join_none
    end else begin
      fork
        absent_encoder_run();
      join_none
    end
    reset(reset_length, 1'b0);
  endtask

  task cycles(int unsigned count);
    repeat (count) @(negedge bus.clk);
  endtask

  // Reset

  // Frames in flight are dropped and every driver is flushed. With first_access set, every input
  // port gets a transfer in the first cycle after reset.
  task reset(int unsigned length, bit first_access);
    @(negedge bus.clk);
    while (!apb.idle()) @(negedge bus.clk);
    shared.hold = 1'b1;
    @(posedge bus.clk);
    bus.rst_n <= 1'b0;
    repeat (length) @(negedge bus.clk);

    board.flush();
    tb_table_reset();
    shared.active_bank = 0;
    shared.restrict_profiles = 1'b0;
    irq_enable = irq_enable_reset();
    foreach (committed_image[b, p]) begin
      written_image[b][p]   = -1;
      committed_image[b][p] = -1;
    end
    if (first_access) queue_first_access();

    shared.hold = 1'b0;
    @(posedge bus.clk);
    bus.rst_n <= 1'b1;
    @(negedge bus.clk);
  endtask

  // Without the encoder, a descriptor and an information beat wait on its ports outside reset,
  // and tb_top checks that they are never taken and that its outputs stay low
  protected task absent_encoder_run();
    forever begin
      @(posedge bus.clk);
      if (shared.hold) begin
        bus.enc_desc_tdata <= DESC_W'(random.next());
        bus.enc_in_tdata   <= BEAT_W'(random.next());
        bus.enc_in_tlast   <= 1'(random.next());
      end
      bus.enc_desc_tvalid <= !shared.hold;
      bus.enc_in_tvalid   <= !shared.hold;
      bus.enc_out_tready  <= 1'(random.next());
    end
  endtask

  // Every profile is disabled after reset, so both descriptors are invalid
  protected function void queue_first_access();
    tb_dec_job dec_job;
    tb_enc_job enc_job;
    first_read = new();
    first_read.write = 1'b0;
    first_read.address = ADDR_STATUS;
    apb.request(first_read);
    dec_job = make_dec(random.below(PROFILES), 64, 0, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, 2);
    submit_dec(dec_job);
    enc_job = make_enc(random.below(PROFILES), 64, 0, SHAPE_ANY, 1);
    submit_enc(enc_job);
  endfunction

  // Registers

  task write_register(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data,
                      logic [3:0] strobe = 4'hf, bit expect_error = 1'b0);
    bit error;
    apb.write(address, data, strobe, error);
    if (error !== expect_error)
      shared.error($sformatf(
                   "APB write of 0x%08h to 0x%03h: PSLVERR expected %b seen %b",
                   data,
                   address,
                   expect_error,
                   error
                   ));
  endtask

  task read_register(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                     input bit expect_error = 1'b0);
    bit error;
    apb.read(address, data, error);
    if (error !== expect_error)
      shared.error($sformatf(
                   "APB read of 0x%03h: PSLVERR expected %b seen %b", address, expect_error, error
                   ));
  endtask

  task check_register(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] expected, string name,
                      logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read_register(address, data);
    if ((data & mask) !== (expected & mask))
      shared.error($sformatf(
                   "%s (0x%03h): expected 0x%08h seen 0x%08h (mask 0x%08h)",
                   name,
                   address,
                   expected,
                   data,
                   mask
                   ));
  endtask

  function logic [APB_ADDR_W-1:0] table_address(int bank, int profile, int word);
    return APB_ADDR_W'(int'(ADDR_TABLE) + bank * BANK_BYTES + profile * PROFILE_BYTES + word * 4);
  endfunction

  task read_status(output logic [APB_DATA_W-1:0] status);
    read_register(ADDR_STATUS, status);
  endtask

  // Waits until the inactive bank takes writes; it stays so until the next commit
  task wait_inactive_free(longint unsigned limit = 200_000);
    logic [APB_DATA_W-1:0] status;
    longint unsigned start;
    start = bus.cycle;
    forever begin
      read_status(status);
      if (!status[STATUS_INACTIVE_LOCKED] && !status[STATUS_COMMIT_PENDING]) break;
      if (bus.cycle - start > limit) begin
        shared.error($sformatf("inactive bank still locked after %0d cycles", limit));
        break;
      end
      cycles(16);
    end
  endtask

  // An image read from a file gets the soft output's SHIFT as it is loaded into a bank. The SHIFT
  // goes round 0..4 from a random start, so that a bank of five entries or more has each of them.
  // Images made by the testbench keep theirs, so that a kept entry stays the same profile.
  protected function void choose_shifts(inout int entries[PROFILES]);
    int shift = random.below(SOFT_SHIFTS);
    for (int p = 0; p < PROFILES; p++) begin
      if (entries[p] < 0 || tb_image_shift_chosen(entries[p]) != 0) continue;
      entries[p] = tb_image_reshift(entries[p], shift);
      shift = (shift + 1) % SOFT_SHIFTS;
    end
  endfunction

  function int image_shift(int image);
    return int'(tb_image_word(image, 0) >> SOFT_SHIFT_LSB) & 7;
  endfunction

  // Writes all 32 words of every entry of the inactive bank. A disabled entry gets CFG zero and
  // random words, which the commit must not check.
  task load_bank(int entries[PROFILES]);
    int bank;
    logic [APB_DATA_W-1:0] value;
    bank = 1 - shared.active_bank;
    choose_shifts(entries);
    wait_inactive_free();
    for (int p = 0; p < PROFILES; p++) begin
      for (int w = 0; w < PROFILE_WORDS; w++) begin
        if (entries[p] >= 0) value = tb_image_word(entries[p], w);
        else value = w == 0 ? '0 : APB_DATA_W'(random.next());
        write_register(table_address(bank, p, w), value);
        tb_table_write(bank, p, w, value, 'hf);
      end
      written_image[bank][p] = entries[p];
    end

    // Read back
    for (int p = 0; p < PROFILES; p++) begin
      int word = random.below(PROFILE_WORDS);
      check_register(table_address(bank, p, 0), tb_table_word(bank, p, 0), "table CFG word");
      check_register(table_address(bank, p, word), tb_table_word(bank, p, word), "table word");
    end
  endtask

  // BUILD of the block under test
  function logic [APB_DATA_W-1:0] build_value();
    logic [APB_DATA_W-1:0] value = BUILD_VALUE;
    value[BUILD_ENCODER] = shared.has_encoder;
    value[BUILD_STATISTICS] = shared.has_statistics;
    value[BUILD_SHORTENING] = shared.has_shortening;
    value[BUILD_SOFT_OUTPUT] = shared.has_soft;
    value[BUILD_ECC] = shared.has_ecc;
    return value;
  endfunction

  // Interrupt sources 9 to 11 exist only with window memory ECC
  function logic [APB_DATA_W-1:0] irq_enable_reset();
    return shared.has_ecc ? IRQ_ENABLE_RESET_ECC : IRQ_ENABLE_RESET;
  endfunction

  function logic [APB_DATA_W-1:0] irq_sources();
    return shared.has_ecc ? (32'h1 << IRQ_SOURCES) - 1 : (32'h1 << IRQ_ECC_CORRECTED) - 1;
  endfunction

  // ECC registers against the expectations; without ECC they read zero and answer without error
  task check_ecc_registers();
    if (!shared.has_ecc) begin
      for (int n = 0; n < 4; n++) begin
        check_register(APB_ADDR_W'(ADDR_ECC_CORRECTED + 4 * n), '0, "ECC register without ECC");
      end
      return;
    end
    check_register(ADDR_ECC_CORRECTED, saturated(board.ecc_corrected), "ECC_CORRECTED");
    check_register(ADDR_ECC_UNCORRECT, saturated(board.ecc_uncorrect), "ECC_UNCORRECT");
    check_register(ADDR_ECC_CAPTURE, board.ecc_capture, "ECC_CAPTURE");
  endtask

  function logic [APB_DATA_W-1:0] saturated(longint unsigned count);
    return count > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : count[31:0];
  endfunction

  // One counter, or its unmapped address in a build without statistics
  task check_counter(int n, logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] data;
    logic [APB_ADDR_W-1:0] address;
    address = APB_ADDR_W'(ADDR_COUNTERS + 4 * n);
    if (shared.has_statistics) begin
      check_register(address, expected, counter_name(n));
      return;
    end
    read_register(address, data, 1'b1);
    if (data !== '0)
      shared.error(
          $sformatf(
          "%s (0x%03h) without statistics: read returned 0x%08h", counter_name(n), address, data));
  endtask

  // Commit

  protected int commit_bank;
  protected int commit_rule;
  protected int commit_profile;
  protected longint unsigned commit_cycle;

  // Requests a commit of the inactive bank. Until it completes, new descriptors only use profiles
  // that are the same in both banks, because the cycle in which the stamp changes is not
  // visible at the ports.
  task commit_start();
    commit_bank = 1 - shared.active_bank;
    commit_rule = tb_table_check(commit_bank, commit_profile);
    if (commit_rule < 0) shared.error("testbench: commit of a bank not completely written");
    for (int p = 0; p < PROFILES; p++)
      shared.stable_profiles[p] = tb_table_stable(commit_bank, shared.active_bank, p) != 0;
    shared.restrict_profiles = 1'b1;

    while (dec_desc.unstable_waiting() || enc_desc.unstable_waiting()) @(negedge bus.clk);
    write_register(ADDR_CTRL, 32'(1) << CTRL_COMMIT);
    commit_cycle = bus.cycle;
  endtask

  // Waits for COMMIT_PENDING to clear and checks the outcome. STATUS is read once more after
  // that, because ACTIVE_BANK changes in the cycle after the commit completes.
  task commit_finish(longint unsigned limit = longint'(COMMIT_LIMIT) + 64);
    logic [APB_DATA_W-1:0] status;
    int old_bank;
    old_bank = shared.active_bank;
    forever begin
      read_status(status);
      if (!status[STATUS_COMMIT_PENDING]) break;
      if (bus.cycle - commit_cycle > limit) begin
        shared.error($sformatf(
                     "commit of bank %0d still pending after %0d cycles",
                     commit_bank,
                     bus.cycle - commit_cycle
                     ));
        break;
      end
    end
    read_status(status);
    $display("cycle %0d: commit of bank %0d done after %0d cycles, STATUS 0x%08h", bus.cycle,
             commit_bank, bus.cycle - commit_cycle, status);

    if (commit_rule == 0) begin
      if (status[STATUS_ACTIVE_BANK] !== 1'(commit_bank) || status[STATUS_COMMIT_ERROR] !== 1'b0 ||
          status[STATUS_ERROR_PROFILE+:3] !== '0 || status[STATUS_ERROR_RULE+:3] !== '0)
        shared.error($sformatf(
                     "commit of bank %0d: expected success, STATUS 0x%08h", commit_bank, status));
    end else begin
      if (status[STATUS_ACTIVE_BANK] !== 1'(old_bank) || status[STATUS_COMMIT_ERROR] !== 1'b1 ||
          int'(status[STATUS_ERROR_PROFILE+:3]) != commit_profile ||
          int'(status[STATUS_ERROR_RULE+:3]) != commit_rule)
        shared.error($sformatf(
                     "commit of bank %0d: expected refusal with profile %0d rule %0d, STATUS 0x%08h",
                     commit_bank,
                     commit_profile,
                     commit_rule,
                     status
                     ));
    end

    // The bank that the block shows active is followed, so that one fault is reported once
    if (status[STATUS_ACTIVE_BANK] === 1'(commit_bank) && status[STATUS_COMMIT_ERROR] === 1'b0) begin
      tb_table_commit(commit_bank);
      for (int p = 0; p < PROFILES; p++) begin
        committed_image[commit_bank][p] = written_image[commit_bank][p];
      end
      shared.active_bank = commit_bank;
      board.irq_expected[IRQ_COMMIT_DONE] = 1'b1;
    end else begin
      board.irq_expected[IRQ_COMMIT_FAIL] = 1'b1;
    end
    shared.restrict_profiles = 1'b0;
  endtask

  task commit();
    commit_start();
    commit_finish();
  endtask

  function int expected_commit_rule();
    return commit_rule;
  endfunction

  // Tables of a test: count random usable images in random entries, the other entries disabled
  function void choose_entries(int count, output int entries[PROFILES]);
    int order[$];
    int pool [$];
    for (int p = 0; p < PROFILES; p++) begin
      entries[p] = -1;
      order.push_back(p);
    end
    for (int n = 0; n < count && order.size() > 0; n++) begin
      int pick = random.below(order.size());
      if (pool.size() == 0) pool = usable;
      entries[order[pick]] = pool[random.below(pool.size())];
      order.delete(pick);
    end
  endfunction

  function int image_memory(int image);
    return int'(tb_image_word(image, 0) >> 8 & 'h7f) - 1;
  endfunction

  // Irregular copy of the regular image of the largest memory, made by the testbench once, so that
  // every build has an irregular profile whatever its images, and the full build one with a memory
  // above 32; -1 when none was found
  function int thin_image();
    int base;
    int pool [$];
    if (thinned_made) return thinned;
    thinned_made = 1'b1;
    pool = regular.size() > 0 ? regular : usable;
    base = pool[0];
    foreach (pool[n]) if (image_memory(pool[n]) > image_memory(base)) base = pool[n];
    thinned = tb_image_thin(base, random.next());
    if (thinned < 0)
      shared.error($sformatf(
                   "testbench: no irregular copy of %s meets the rules", tb_image_name(base)));
    else
      $display(
          "irregular copy %s: %0d absent entries", tb_image_name(thinned), tb_image_absent(thinned)
      );
    return thinned;
  endfunction

  // Tables of both kinds: about half the entries irregular, the testbench's own irregular copy
  // among them, the others regular images
  function void choose_mixed_entries(int count, output int entries[PROFILES]);
    int picks[$];
    int pool [$];
    int order[$];
    int pick;
    if (thin_image() >= 0) picks.push_back(thin_image());
    pool = irregular;
    while (picks.size() < (count + 1) / 2 && pool.size() > 0) begin
      pick = random.below(pool.size());
      picks.push_back(pool[pick]);
      pool.delete(pick);
    end
    pool.delete();
    while (picks.size() < count) begin
      if (pool.size() == 0) pool = regular.size() > 0 ? regular : usable;
      pick = random.below(pool.size());
      picks.push_back(pool[pick]);
      pool.delete(pick);
    end
    for (int p = 0; p < PROFILES; p++) begin
      entries[p] = -1;
      order.push_back(p);
    end
    foreach (picks[n]) begin
      if (order.size() == 0) break;
      pick = random.below(order.size());
      entries[order[pick]] = picks[n];
      order.delete(pick);
    end
  endfunction

  function bit profile_irregular(int profile);
    return tb_profile_absent(shared.active_bank, profile) > 0;
  endfunction

  task setup_tables(int count = PROFILES - 1);
    int entries[PROFILES];
    choose_entries(count, entries);
    load_bank(entries);
    commit();
  endtask

  // Frames

  function string image_name(int bank, int profile);
    int image = committed_image[bank][profile];
    return image >= 0 ? tb_image_name(image) : "disabled";
  endfunction

  protected function void fill_job(tb_job job, int profile, int length, int shorten);
    job.tag = next_tag;
    next_tag = (next_tag + 1) % (1 << TAG_W);
    job.bank = shared.active_bank;
    job.profile = profile;
    job.profile_name = image_name(job.bank, profile);
    job.length = length;
    job.shorten = shorten;
    job.any_bank = shared.restrict_profiles;
    job.descriptor = '0;
    job.descriptor.tag = TAG_W'(job.tag);
    job.descriptor.profile = PROFILE_W'(profile);
    job.descriptor.reserved = 13'(random.next());
    job.descriptor.length = FRAME_LEN_W'(length);
    job.descriptor.shorten = SHORTEN_W'(shorten);
  endfunction

  // Decoder frame whose LLRs come from random information encoded by the model
  function tb_dec_job make_dec(int profile, int length, int shorten, channel_e channel,
                               real ebn0 = 0.0, shape_e shape = SHAPE_NORMAL, int arg = 0,
                               bit forced_garbage = 1'b0);
    tb_dec_job job = new_dec(profile, length, shorten);
    tb_dec_source(job.id, SOURCE_RANDOM, random.next(), 0);
    tb_dec_channel(job.id, channel, ebn0, random.next());
    if (forced_garbage) tb_dec_forced_garbage(job.id, random.next());
    tb_dec_packet(job.id, shape, arg, random.next());
    finish_dec(job);
    return job;
  endfunction

  // Noisy frame of random information that the model settles first in stage target (-1 for
  // never), or null. settled gives the stage that settled a frame thrown away, -1 for a later one
  // or none. The draws are those of make_dec, and only a kept frame is decoded whole.
  function tb_dec_job make_settled_dec(int profile, int length, int shorten, real ebn0, int target,
                                       output int settled);
    tb_dec_job job = new_dec(profile, length, shorten);
    longint unsigned packet_seed;
    tb_dec_source(job.id, SOURCE_RANDOM, random.next(), 0);
    tb_dec_channel(job.id, CHANNEL_AWGN, ebn0, random.next());
    packet_seed = random.next();
    settled = tb_dec_settle_probe(job.id, target < 0 ? DECODER_STAGES - 1 : target);
    if (settled != target) begin
      tb_dec_free(job.id);
      return null;
    end
    tb_dec_packet(job.id, SHAPE_NORMAL, 0, packet_seed);
    finish_dec(job);
    if (job.settled != target)
      shared.error(
          $sformatf(
          "model: %s settles in stage %0d, its probe in %0d", job.describe(), job.settled, target));
    return job;
  endfunction

  // Decoder frame whose LLRs come from a coded frame seen on enc_out
  function tb_dec_job make_loopback_dec(tb_enc_job coded, channel_e channel, real ebn0);
    tb_dec_job job = new_dec(coded.profile, coded.length, coded.shorten);
    tb_dec_source(job.id, SOURCE_ENCODER, random.next(), coded.id);
    tb_dec_channel(job.id, channel, ebn0, random.next());
    tb_dec_packet(job.id, SHAPE_NORMAL, 0, random.next());
    finish_dec(job);
    return job;
  endfunction

  // Decoder frame with the LLRs of another frame of the same length, under another profile
  function tb_dec_job make_dec_copy(tb_dec_job source, int profile);
    tb_dec_job job = new_dec(profile, source.length, source.shorten);
    tb_dec_copy(job.id, source.id);
    tb_dec_packet(job.id, SHAPE_NORMAL, 0, random.next());
    finish_dec(job);
    return job;
  endfunction

  protected function tb_dec_job new_dec(int profile, int length, int shorten);
    tb_dec_job job = new();
    fill_job(job, profile, length, shorten);
    job.id = tb_dec_new(job.bank, profile, job.tag, length, shorten);
    job.shift = tb_dec_shift(job.id);
    return job;
  endfunction

  // Prediction, after any change to the LLRs
  function void finish_dec(tb_dec_job job);
    bit [DEC_USER_W-1:0] user;
    dec_status_t status;
    int weight;
    job.beats = tb_dec_finish(job.id);
    job.slots = tb_dec_slots(job.id);
    job.last_slot = tb_dec_last_slot(job.id);
    job.flags = tb_dec_flags(job.id);
    job.user_bits = tb_dec_user_bits(job.id);
    job.info_bits = tb_dec_info_bits(job.id);
    job.corrected_ones = longint'(tb_dec_corrected(job.id, 0));
    job.corrected_zeros = longint'(tb_dec_corrected(job.id, 1));
    tb_dec_user(job.id, user);
    job.user = user;
    job.gated = job.valid() && tb_profile_gate(job.bank, job.profile) != 0;
    job.stages = tb_dec_stages(job.id);
    job.settled = tb_dec_settled(job.id);
    check_rule(job);

    // Every codeword behind a frame, from the model's encoder or from enc_out, has zero syndrome,
    // and so has a noiseless frame of one after decoding
    weight = tb_dec_code_syndrome(job.id);
    if (weight > 0)
      shared.error($sformatf(
                   "the codeword behind %s has syndrome weight %0d", job.describe(), weight));
    status = user;
    if (job.exact() && status.syndrome_weight != 0)
      shared.error($sformatf(
                   "model: noiseless %s decodes with syndrome weight %0d",
                   job.describe(),
                   status.syndrome_weight
                   ));
  endfunction

  // The model's STAGES against the rule of the specification: a gated frame settled first in
  // stage s is skipped by every stage t > s with (t - s) * L >= N - 1 + V, and an error frame
  // shows zero
  protected function void check_rule(tb_dec_job job);
    int expected = job.valid() ? DECODER_STAGES : 0;
    int reach = job.length - 1 + tb_mark_delay();
    int spacing = tb_stage_spacing();
    if (job.gated && job.settled >= 0) begin
      expected = job.settled + (reach + spacing - 1) / spacing;
      if (expected > DECODER_STAGES) expected = DECODER_STAGES;
    end
    if (job.stages != expected)
      shared.error($sformatf(
                   "model: %s%s settled in stage %0d leaves with STAGES %0d, the rule gives %0d",
                   job.gated ? "gated " : "",
                   job.describe(),
                   job.settled,
                   job.stages,
                   expected
                   ));
  endfunction

  function tb_enc_job make_enc(int profile, int length, int shorten, shape_e shape, int arg,
                               bit ones = 1'b0);
    tb_enc_job job = new();
    fill_job(job, profile, length, shorten);
    job.id = tb_enc_new(job.bank, profile, job.tag, length, shorten);
    tb_enc_packet(job.id, shape, arg, int'(ones), random.next());
    job.slots = tb_enc_finish(job.id);
    job.beats = tb_enc_beats(job.id);
    job.flags = tb_enc_flags(job.id);
    job.data_slots = tb_enc_data_slots(job.id);
    job.info_bits = tb_enc_info_bits(job.id);
    job.user_bits = tb_enc_user_bits(job.id);
    job.beat_cycle = new[job.beats];
    job.slot_valid = new[job.slots];
    return job;
  endfunction

  function void submit_dec(tb_dec_job job);
    board.expect_dec(job);
    dec_desc.push(job);
    llr.push(job);
  endfunction

  function void submit_enc(tb_enc_job job);
    if (!shared.has_encoder) begin
      withheld_encoder_frames++;
      job.sent = 1'b1;
      job.checked = 1'b1;
      job.release_model();
      return;
    end
    board.expect_enc(job);
    enc_desc.push(job);
    info.push(job);
  endfunction

  // A random enabled profile of the active bank, or -1 when none may be used now
  function int pick_profile();
    int choices[$];
    for (int p = 0; p < PROFILES; p++) begin
      if (tb_profile_enabled(shared.active_bank, p) != 0 && shared.profile_allowed(p))
        choices.push_back(p);
    end
    if (choices.size() == 0) return -1;
    return choices[random.below(choices.size())];
  endfunction

  function int disabled_profile();
    for (int p = 0; p < PROFILES; p++) if (tb_profile_enabled(shared.active_bank, p) == 0) return p;
    return -1;
  endfunction

  // Length and shortening of a valid frame of the given size
  function void frame_size(int profile, size_e size, output int length, output int shorten);
    int memory = tb_profile_memory(shared.active_bank, profile);
    int info_bits = tb_profile_info_bits(shared.active_bank, profile);
    int low;
    int capacity;
    int bits;
    case (size)
      SIZE_TAIL_ONLY: begin
        if (memory >= MIN_FRAME && random.chance(70)) begin
          length  = random.between(MIN_FRAME, memory);
          shorten = 0;
        end else begin
          length  = random.between(MIN_FRAME > memory + 1 ? MIN_FRAME : memory + 1, memory + 4);
          shorten = (length - memory) * info_bits;
        end
      end
      SIZE_ONE_BEAT: begin
        length = MIN_FRAME > memory + 1 ? MIN_FRAME : memory + 1;
        capacity = (length - memory) * info_bits;
        bits = random.between(1, capacity < BEAT_W ? capacity : BEAT_W);
        shorten = capacity - bits;
      end
      default: begin
        low = size == SIZE_LONG ? 200 : memory + 2;
        if (low < MIN_FRAME) low = MIN_FRAME;
        length = random.between(low, size == SIZE_LONG ? longest_frame : memory + 40);
        if (length > MAX_FRAME) length = MAX_FRAME;
        capacity = (length - memory) * info_bits;
        if (capacity <= BEAT_W) begin
          length   = MIN_FRAME > memory + 3 ? MIN_FRAME : memory + 3;
          capacity = (length - memory) * info_bits;
        end
        shorten = random.chance(50) ? 0 : random.between(0, capacity - BEAT_W - 1);
      end
    endcase
    if (!shared.has_shortening) shorten = 0;
  endfunction

  function size_e random_size();
    int draw = random.below(100);
    if (draw < 12) return SIZE_TAIL_ONLY;
    if (draw < 27) return SIZE_ONE_BEAT;
    if (draw < 85) return SIZE_BEATS;
    return SIZE_LONG;
  endfunction

  // Descriptor that breaks one of the validity rules
  function void invalid_descriptor(output int profile, output int length, output int shorten);
    int memory;
    int info_bits;
    int kind = random.below(4);
    profile = pick_profile();
    if (kind == 0 && disabled_profile() >= 0) begin
      profile = disabled_profile();
      length  = random.between(MIN_FRAME, 200);
      shorten = 0;
      return;
    end
    if (profile < 0) profile = random.below(PROFILES);
    memory = tb_profile_memory(shared.active_bank, profile);
    info_bits = tb_profile_info_bits(shared.active_bank, profile);
    case (kind)
      1: begin
        length  = random.between(0, MIN_FRAME - 1);
        shorten = 0;
      end
      2: begin
        length  = random.between(MAX_FRAME + 1, (1 << FRAME_LEN_W) - 1);
        shorten = 0;
      end
      default: begin
        length  = random.between(MIN_FRAME > memory + 1 ? MIN_FRAME : memory + 1, memory + 60);
        shorten = (length - memory) * info_bits + random.between(1, 1000);

        // Without shortening even an S that fits is invalid
        if (!shared.has_shortening && info_bits > 0 && random.chance(50))
          shorten = random.between(1, (length - memory) * info_bits);
      end
    endcase
  endfunction

  function channel_e random_channel(output real ebn0);
    int draw = random.below(100);
    ebn0 = ebn0_low + (ebn0_high - ebn0_low) * real'(random.below(1001)) / 1000.0;
    if (draw < noisy_percent) return CHANNEL_AWGN;
    if (draw < noisy_percent + (100 - noisy_percent) * 7 / 10) return CHANNEL_NOISELESS;
    if (draw < 95) return CHANNEL_FULL;
    return CHANNEL_GARBAGE;
  endfunction

  // Random decoder frame of a valid descriptor, or an error case with the given chance
  function tb_dec_job random_dec(size_e size, int error_percent = 0);
    int profile;
    int length;
    int shorten;
    real ebn0;
    channel_e channel;
    int draw;
    int slots;
    profile = pick_profile();
    if (profile < 0) return null;
    frame_size(profile, size, length, shorten);
    channel = random_channel(ebn0);
    draw = random.below(100);
    if (draw < error_percent / 2) begin
      invalid_descriptor(profile, length, shorten);
      slots = random.between(1, 5);
      return make_dec(profile, length, shorten, CHANNEL_GARBAGE, 0.0, SHAPE_ANY, slots);
    end
    if (draw < error_percent * 3 / 4) begin
      slots = random.between(1, length - 1);
      return make_dec(profile, length, shorten, channel, ebn0, SHAPE_EARLY, slots - 1);
    end
    if (draw < error_percent) begin
      slots = random.between(1, 4);
      return make_dec(profile, length, shorten, channel, ebn0, SHAPE_MISSING, slots);
    end
    return make_dec(profile, length, shorten, channel, ebn0, SHAPE_NORMAL, 0, random.chance(30));
  endfunction

  function tb_enc_job random_enc(size_e size, int error_percent = 0);
    int profile;
    int length;
    int shorten;
    int needed;
    int draw;
    profile = pick_profile();
    if (profile < 0) return null;
    frame_size(profile, size, length, shorten);
    needed = (tb_frame_bits(shared.active_bank, profile, length, shorten) + BEAT_W - 1) / BEAT_W;
    draw   = random.below(100);
    if (draw < error_percent / 2) begin
      invalid_descriptor(profile, length, shorten);
      return make_enc(profile, length, shorten, SHAPE_ANY, random.between(1, 3));
    end
    if (draw < error_percent * 3 / 4 && needed >= 2)
      return make_enc(profile, length, shorten, SHAPE_EARLY, random.between(1, needed - 1));
    if (draw < error_percent)
      return make_enc(profile, length, shorten, SHAPE_MISSING, random.between(1, 3));
    return make_enc(profile, length, shorten, SHAPE_NORMAL, 0, random.chance(3));
  endfunction

  protected function bit loopback_ready();
    if (board.loopback.size() == 0 || shared.hold) return 1'b0;
    return shared.profile_allowed(board.loopback[0].profile);
  endfunction

  // Demapper model for loopback: every coded frame comes back as a decoder frame
  protected task loopback_run();
    tb_enc_job coded;
    tb_dec_job job;
    channel_e channel;
    real ebn0;
    forever begin
      @(negedge bus.clk);
      while (loopback_ready()) begin
        coded = board.loopback.pop_front();
        channel = random.chance(noisy_percent) ? CHANNEL_AWGN : CHANNEL_NOISELESS;
        ebn0 = ebn0_low + (ebn0_high - ebn0_low) * real'(random.below(1001)) / 1000.0;
        job = make_loopback_dec(coded, channel, ebn0);
        coded.keep = 1'b0;
        coded.release_model();
        submit_dec(job);
      end
    end
  endtask

  // Completion

  function bit idle();
    return apb.idle() && dec_desc.idle() && enc_desc.idle() && llr.idle() && info.idle() &&
        board.idle();
  endfunction

  function string progress();
    return $sformatf(
        "waiting: decoder descriptors %0d, LLR frames %0d, encoder descriptors %0d, info frames %0d, decoded frames %0d, soft frames %0d, coded frames %0d, loopback %0d",
        dec_desc.waiting(),
        llr.waiting(),
        enc_desc.waiting(),
        info.waiting(),
        board.dec_expected.size(),
        board.soft_expected.size(),
        board.enc_expected.size(),
        board.loopback.size()
    );
  endfunction

  task drain(longint unsigned limit = 400_000);
    longint unsigned start;
    start = bus.cycle;
    while (!idle()) begin
      @(negedge bus.clk);
      if (bus.cycle - start > limit) begin
        shared.error($sformatf("drain: not finished after %0d cycles; %s", limit, progress()));
        if (board.dec_expected.size() > 0)
          shared.error($sformatf(
                       "next decoded frame: %s, %0d of %0d beats seen",
                       board.dec_expected[0].describe(),
                       board.dec_expected[0].beats_seen,
                       board.dec_expected[0].beats
                       ));
        if (board.soft_expected.size() > 0)
          shared.error($sformatf(
                       "next soft frame: %s, %0d of %0d beats seen",
                       board.soft_expected[0].describe(),
                       board.soft_expected[0].soft_beats_seen,
                       board.soft_expected[0].beats
                       ));
        if (board.enc_expected.size() > 0)
          shared.error($sformatf(
                       "next coded frame: %s, %0d of %0d slots seen",
                       board.enc_expected[0].describe(),
                       board.enc_expected[0].slots_seen,
                       board.enc_expected[0].slots
                       ));
        return;
      end
    end
    cycles(64);
  endtask

  // Counters and interrupt status against the predictions, then the status is cleared. A frame
  // changed by an uncorrectable window or record word adds corrected counts of its own, which
  // must lie within its symbols, and may leave DEC_UNCORRECTABLE unraised.
  task check_counters();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    logic [APB_DATA_W-1:0] mask;
    for (int n = 0; n < COUNTERS; n++) begin
      expected = saturated(board.counters[n]);
      if (board.corrected_slack > 0 && shared.has_statistics &&
          (n == COUNT_CORRECTED_ONES || n == COUNT_CORRECTED_ZEROS)) begin
        read_register(APB_ADDR_W'(ADDR_COUNTERS + 4 * n), data);
        if (longint'(data) < board.counters[n] ||
            longint'(data) > board.counters[n] + board.corrected_slack)
          shared.error($sformatf(
                       "%s: 0x%08h, expected 0x%08h plus at most %0d for frames changed by an uncorrectable word",
                       counter_name(
                           n
                       ),
                       data,
                       expected,
                       board.corrected_slack
                       ));
        board.counters[n] = longint'(data);
        continue;
      end
      check_counter(n, expected);
    end
    board.corrected_slack = 0;
    check_ecc_registers();
    mask = ~APB_DATA_W'(board.irq_uncertain);
    read_register(ADDR_IRQ_STATUS, data);
    if ((data & mask) !== (APB_DATA_W'(board.irq_expected) & mask))
      shared.error($sformatf(
                   "IRQ_STATUS: expected 0x%03h seen 0x%03h (mask 0x%03h)",
                   board.irq_expected,
                   data,
                   mask & irq_sources()
                   ));
    if (bus.irq !== |(data & irq_enable))
      shared.error(
          $sformatf(
          "irq is %b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", bus.irq, data, irq_enable));
    write_register(ADDR_IRQ_STATUS, APB_DATA_W'(board.irq_expected | board.irq_uncertain));
    board.irq_expected  = '0;
    board.irq_uncertain = '0;
    read_register(ADDR_IRQ_STATUS, data);
    if (data !== '0) shared.error($sformatf("IRQ_STATUS 0x%03h after clearing", data));
    cycles(2);
    if (bus.irq !== 1'b0) shared.error("irq still high after IRQ_STATUS was cleared");
  endtask

  function string counter_name(int n);
    string names[COUNTERS] = '{
        "DEC_FRAMES",
        "DEC_UNCORRECT",
        "DEC_INVALID",
        "DEC_EARLY",
        "DEC_MISSING",
        "ENC_FRAMES",
        "ENC_INVALID",
        "ENC_EARLY",
        "ENC_MISSING",
        "CORRECTED_ONES",
        "CORRECTED_ZEROS",
        "STAGES_SKIPPED"
    };
    return names[n];
  endfunction

  protected task watchdog();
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

  function void report();
    if (board.ecc_damaged_frames > 0 || board.lenient_beats > 0)
      $display(
          "ECC: %0d frames changed by an uncorrectable word, %0d beats taken unchecked after a fatal event",
          board.ecc_damaged_frames,
          board.lenient_beats
      );
    $display(
        "frames: %0d decoded (%0d uncorrectable, %0d noiseless checked against their source), %0d error frames, %0d coded",
        board.dec_frames, board.dec_uncorrectable, board.dec_exact, board.dec_error_frames,
        board.enc_frames);
    if (board.gated_frames > 0)
      $display(
          "stage gating: %0d gated frames, %0d of them skipped, %0d stages skipped in all",
          board.gated_frames,
          board.skipped_frames,
          board.stages_skipped
      );
    if (shared.has_soft)
      $display(
          "soft output: %0d frames checked, the two decoder outputs at most %0d beats apart",
          board.soft_frames,
          board.most_lead
      );
    $display("APB: %0d transfers, at most %0d wait states", apb.transfers, apb.most_wait_states);
    if (board.latency_checked > 0) begin
      $display("latency: %0d frames checked, %0d to %0d cycles, formula %0d, %0d failed",
               board.latency_checked, board.latency_min, board.latency_max, DECODER_LATENCY,
               board.latency_failed);
      $display("latency: %0d frames with slot N-1 after a gap, first beats checked: %0d",
               board.latency_after_gap, board.first_beat_checked);
    end
    if (withheld_encoder_frames > 0)
      $display(
          "encoder frames not sent to a build without the encoder: %0d", withheld_encoder_frames
      );
    if (board.encoder_slots_timed > 0)
      $display("encoder timing: %0d slots checked", board.encoder_slots_timed);
    coverage.report();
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
