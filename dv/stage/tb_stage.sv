// Testbench of one decoder stage and of the stage chain against the reference model
module tb_stage;
  import hv_pkg::*;
  import hv_stage_pkg::*;

  localparam int unsigned POST_BITS = $bits(posterior_slot_t);
  localparam int unsigned CHECK_BITS = $bits(check_record_t);
  localparam int unsigned IMAGE_BITS = PROFILE_WORDS * 32;
  localparam int unsigned CHAIN_LATENCY = STAGES * STAGE_LATENCY;
  localparam int unsigned MAX_PROFILES = 96;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
`ifdef HV_LAYOUT
  localparam bit LAYOUT = 1'b1;
`else
  localparam bit LAYOUT = 1'b0;
`endif

  import "DPI-C" function void tb_init(
    input int layout,
    input longint seed
  );
  import "DPI-C" function int tb_random(input int range);
  import "DPI-C" function int tb_profile_add(input bit [IMAGE_BITS-1:0] image);
  import "DPI-C" function int tb_profile_make(
    input int ksel,
    input int modulus,
    input int offset,
    input int pattern,
    input int shape,
    output bit [IMAGE_BITS-1:0] image
  );
  import "DPI-C" function int tb_frame_make(
    input  int profile,
    input  int length,
    input  int shorten,
    input  int noiseless,
    output int data_slots,
    output int user_bits
  );
  import "DPI-C" function void tb_slot_stimulus(
    input int frame,
    input int slot,
    output bit [POST_BITS-1:0] stage_posterior,
    output bit [CHECK_BITS-1:0] stage_check,
    output bit [POST_BITS-1:0] chain_posterior
  );
  import "DPI-C" function void tb_slot_junk(
    output bit [ POST_BITS-1:0] posterior,
    output bit [CHECK_BITS-1:0] check
  );
  import "DPI-C" function int tb_slot_check(
    input int frame,
    input int slot,
    input int chain,
    input bit [POST_BITS-1:0] posterior,
    input bit [CHECK_BITS-1:0] check
  );
  import "DPI-C" function int tb_frame_finish(
    input int frame,
    input int links
  );
  import "DPI-C" function void tb_frame_excuse(input int frame);
  import "DPI-C" function int tb_frame_excused(input int frame);
  import "DPI-C" function int tb_frame_stage_settles(input int frame);
  import "DPI-C" function void tb_frame_skip(input int frame);
  import "DPI-C" function int tb_frame_chain_processed(
    input int frame,
    input int stage
  );
  import "DPI-C" function int tb_frame_chain_settles(
    input int frame,
    input int stage
  );
  import "DPI-C" function int tb_frame_chain_marked(
    input int frame,
    input int stage
  );
  import "DPI-C" function int tb_profile_memory(input int profile);

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_FRAME,
    SLOT_MARKER
  } slot_kind_e;

  // One interval of the schedule, the mark driven on the single stage's channels with it, and the
  // injection to arm once it is presented. The chain takes the record as the scheduler sends it,
  // and the single stage may take it marked or with stages already skipped.
  typedef struct {
    slot_kind_e kind;
    int frame;
    int slot;
    slot_tag_t tag;
    frame_record_t record;
    frame_record_t stage_record;
    marks_t marks;
    int advance_percent;
    int arm;
  } plan_t;

  // What the single stage does with a frame
  typedef struct {
    bit skipped;
    bit marked;
  } gating_t;

  // An injection, the frame that owns the flipped word and what the stage must report
  typedef struct {
    ecc_memory_e memory;
    int bank;
    int first_bit;
    int second_bit;
    bit double_flip;
    bit stalled;
    bit last_slot;
    int owner_frame;
    int owner_slot;
    int flagged_slot;
    ecc_flags_t flags;
    bit fatal;
    int place_bank;
    int place_address;
    bit data_changed;
    int applied;
    int corrected;
    int uncorrectable;
    int fatals;
    bit captured;
    ecc_event_t capture;
  } injection_t;

  logic clk;
  logic rst_n;
  logic advance_q;
  int   errors;

  hv_flow_if flow ();
  hv_slot_if stage_in ();
  hv_slot_if stage_out ();
  hv_slot_if chain_in ();
  hv_slot_if chain_out ();

  hv_slot_if plain_out ();

  // ECC ports of the stage under test and of the same stage built without ECC
  logic record_has_reader;
  logic inject_arm;
  ecc_inject_t inject;
  logic stage_applied;
  ecc_event_t stage_event;
  logic plain_applied;
  ecc_event_t plain_event;
  marks_t stage_marks;
  mark_t stage_settled;
  mark_t plain_settled;

  hv_stage dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance_next(flow.advance_next),
      .in_tag(stage_in.tag),
      .in_posterior(stage_in.posterior),
      .in_check(stage_in.check),
      .in_record_valid(stage_in.record_valid),
      .in_record(stage_in.record),
      .out_tag(stage_out.tag),
      .out_posterior(stage_out.posterior),
      .out_check(stage_out.check),
      .out_record_valid(stage_out.record_valid),
      .out_record(stage_out.record),
      .in_ecc(stage_in.ecc),
      .out_ecc(stage_out.ecc),
      .record_has_reader(record_has_reader),
      .inject_arm(inject_arm),
      .inject(inject),
      .inject_applied(stage_applied),
      .ecc_event(stage_event),
      .marks(stage_marks),
      .settled(stage_settled)
  );

  hv_stage #(
      .ECC_EN(1'b0)
  ) plain (
      .clk(clk),
      .rst_n(rst_n),
      .advance_next(flow.advance_next),
      .in_tag(stage_in.tag),
      .in_posterior(stage_in.posterior),
      .in_check(stage_in.check),
      .in_record_valid(stage_in.record_valid),
      .in_record(stage_in.record),
      .out_tag(plain_out.tag),
      .out_posterior(plain_out.posterior),
      .out_check(plain_out.check),
      .out_record_valid(plain_out.record_valid),
      .out_record(plain_out.record),
      .in_ecc(stage_in.ecc),
      .out_ecc(plain_out.ecc),
      .record_has_reader(record_has_reader),
      .inject_arm(inject_arm),
      .inject(inject),
      .inject_applied(plain_applied),
      .ecc_event(plain_event),
      .marks(stage_marks),
      .settled(plain_settled)
  );

  // The chain runs without injections
  hv_ecc_if chain_ecc ();

  assign chain_ecc.inject_arm = 1'b0;
  assign chain_ecc.inject = '0;

  hv_stage_chain chain (
      .clk(clk),
      .rst_n(rst_n),
      .flow(flow),
      .chain_in(chain_in),
      .chain_out(chain_out),
      .ecc(chain_ecc)
  );

  // Slots leaving each stage of the chain, and each stage's verdict
  slot_tag_t link_tag[1:STAGES];
  posterior_slot_t link_posterior[1:STAGES];
  check_record_t link_check[1:STAGES];
  logic link_record_valid[1:STAGES];
  frame_record_t link_record[1:STAGES];
  mark_t [STAGES-1:0] chain_settled;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_link
    assign link_tag[stage] = chain.link[stage].tag;
    assign link_posterior[stage] = chain.link[stage].posterior;
    assign link_check[stage] = chain.link[stage].check;
    assign link_record_valid[stage] = chain.link[stage].record_valid;
    assign link_record[stage] = chain.link[stage].record;
  end

  assign chain_settled = chain.settled;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    advance_q <= rst_n ? flow.advance_next : 1'b0;
  end

  assign flow.credit = 1'b0;

  // Profiles, and the twin of each with GATE set
  profile_t profile_of[MAX_PROFILES];
  bit [IMAGE_BITS-1:0] image_of[MAX_PROFILES];
  int gated_of[int];
  int profile_list[$];
  int alternate_list[2][$];
  int irregular_list[$];
  int profile_count;

  function automatic profile_t parse_profile(bit [IMAGE_BITS-1:0] image);
    profile_t profile;
    logic [31:0] config_word;
    int unsigned modulus;
    config_word = image[31:0];
    modulus = int'(config_word[14:8]);
    profile.gate = config_word[24];
    profile.ksel = ksel_e'(config_word[5:4]);
    profile.offset = config_word[18:16];
    profile.soft_shift = config_word[22:20];
    profile.modulus = config_word[14:8];
    for (int j = 0; j < ROWS; j++) begin
      for (int k = 0; k < MAX_COLUMNS; k++) begin
        int unsigned byte_index = 4 + MAX_COLUMNS * j + k;
        int unsigned entry = MAX_COLUMNS * j + k;
        int unsigned mother = int'(image[8*byte_index+:8]);
        profile.delay[j][k] = delay_t'(modulus == 0 ? mother : mother % modulus);
        profile.rotation[j][k] = image[32*(19+entry/6)+5*(entry%6)+:5];
      end
    end
    return profile;
  endfunction

  function automatic int profile_columns(int index);
    return int'(columns_of(profile_of[index].ksel));
  endfunction

  function automatic bit profile_irregular(int index);
    for (int j = 0; j < ROWS; j++) begin
      for (int k = 0; k < profile_columns(index); k++) begin
        if (!entry_present(profile_of[index].rotation[j][k])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int add_profile(bit [IMAGE_BITS-1:0] image);
    /*verilator no_inline_task*/
    int index = tb_profile_add(image);
    if (index >= 0) begin
      profile_of[index] = parse_profile(image);
      image_of[index]   = image;
      profile_count++;
    end
    return index;
  endfunction

  function automatic int gated_twin(int index);
    /*verilator no_inline_task*/
    bit [IMAGE_BITS-1:0] image;
    if (!gated_of.exists(index)) begin
      image = image_of[index];
      image[24] = 1'b1;
      gated_of[index] = add_profile(image);
      if (gated_of[index] < 0) begin
        $display("profile %0d refused with GATE set", index);
        errors++;
        gated_of[index] = index;
      end
    end
    return gated_of[index];
  endfunction

  // Profile images named one per line in the file given by +profiles=
  task automatic load_profile_files();
    /*verilator no_inline_task*/
    string list_name;
    int list;
    string path;
    logic [31:0] words[PROFILE_WORDS];
    bit [IMAGE_BITS-1:0] image;
    int index;
    if (!$value$plusargs("profiles=%s", list_name)) return;
    list = $fopen(list_name, "r");
    if (list == 0) begin
      $display("cannot open profile list %s", list_name);
      errors++;
      return;
    end
    forever begin
      if ($fscanf(list, "%s", path) != 1) break;
      $readmemh(path, words);
      for (int w = 0; w < PROFILE_WORDS; w++) image[32*w+:32] = words[w];
      index = add_profile(image);
      if (index >= 0) begin
        profile_list.push_back(index);
        if (profile_irregular(index)) irregular_list.push_back(index);
        $display("profile %0d from %s: K %0d, M %0d%s", index, path, profile_columns(index),
                 profile_of[index].modulus, profile_irregular(index) ? ", irregular" : "");
      end else begin
        $display("profile %s skipped: rule %0d of this build", path, -index);
      end
    end
    $fclose(list);
  endtask

  function automatic int make_profile(int ksel, int modulus, int pattern, int shape);
    /*verilator no_inline_task*/
    bit [IMAGE_BITS-1:0] image;
    int index = tb_profile_make(ksel, modulus, tb_random(8), pattern, shape, image);
    if (index < 0) begin
      $display("could not make a profile for K %0d, M %0d", 6 * (ksel + 1), modulus);
      errors++;
      return 0;
    end
    profile_of[index] = parse_profile(image);
    image_of[index]   = image;
    profile_count++;
    return index;
  endfunction

  task automatic make_profiles();
    /*verilator no_inline_task*/
    int high = MAX_MEMORY + 1;
    for (int ksel = 0; ksel < 4; ksel++) begin
      if (!ksel_supported(ksel_e'(ksel))) continue;
      profile_list.push_back(make_profile(ksel, 27 + tb_random(high - 26), 0, 0));
      profile_list.push_back(make_profile(ksel, high, 0, 0));
      alternate_list[0].push_back(make_profile(ksel, high - tb_random(high - 26), 1, 0));
      alternate_list[1].push_back(make_profile(ksel, high - tb_random(high - 26), 2, 0));
    end

    // Irregular profiles go last, so that the regular ones keep their draws
    for (int ksel = 0; ksel < 4; ksel++) begin
      if (!ksel_supported(ksel_e'(ksel))) continue;
      irregular_list.push_back(make_profile(ksel, 27 + tb_random(high - 26), 0, 1));
      irregular_list.push_back(make_profile(ksel, high, 0, 2));
    end
  endtask

  // Schedule
  plan_t plan[$];
  int last_frame;
  int last_frame_start;
  int frames_made;
  int frames_per_k[4];
  int irregular_frames;
  frame_number_t next_number;
  gating_t gating_of[int];

  task automatic add_empty(int count, int advance_percent);
    /*verilator no_inline_task*/
    for (int n = 0; n < count; n++) begin
      plan_t entry;
      entry.kind = SLOT_EMPTY;
      entry.frame = -1;
      entry.slot = 0;
      entry.tag = '0;
      entry.tag.index = SLOT_INDEX_W'(tb_random(1 << SLOT_INDEX_W));
      entry.record = '0;
      entry.stage_record = '0;
      entry.marks = '0;
      entry.advance_percent = advance_percent;
      entry.arm = -1;
      plan.push_back(entry);
    end
  endtask

  task automatic add_marker(int advance_percent);
    /*verilator no_inline_task*/
    plan_t entry;
    entry.kind = SLOT_MARKER;
    entry.frame = -1;
    entry.slot = 0;
    entry.tag = '0;
    entry.tag.error = 1'b1;
    entry.record = '0;
    entry.record.error = 1'b1;
    entry.record.tag = TAG_W'(tb_random(1 << TAG_W));
    entry.record.length = FRAME_LEN_W'(tb_random(1 << FRAME_LEN_W));
    entry.stage_record = entry.record;
    entry.marks = '0;
    entry.advance_percent = advance_percent;
    entry.arm = -1;
    plan.push_back(entry);
  endtask

  // Random gap of empty slots and error markers between frames
  task automatic add_gap(int longest, int advance_percent);
    /*verilator no_inline_task*/
    int count = tb_random(longest + 1);
    for (int n = 0; n < count; n++) begin
      if (tb_random(6) == 0) add_marker(advance_percent);
      else add_empty(1, advance_percent);
    end
  endtask

  task automatic add_frame(int profile, int length, int shorten, int noiseless,
                           int advance_percent);
    /*verilator no_inline_task*/
    int data_slots;
    int user_bits;
    int info_bits;
    int frame;
    frame_record_t record;
    frame = tb_frame_make(profile, length, shorten, noiseless, data_slots, user_bits);
    if (frame < 0) begin
      $display("frame refused: profile %0d, N %0d, S %0d", profile, length, shorten);
      errors++;
      return;
    end
    info_bits = int'(info_bits_of(profile_of[profile].ksel));
    record = '0;
    record.tag = TAG_W'(tb_random(1 << TAG_W));
    record.length = FRAME_LEN_W'(length);
    record.data_slots = FRAME_LEN_W'(data_slots);
    record.bits = BITS_W'(user_bits);
    record.forced_slot = SLOT_INDEX_W'(user_bits / info_bits);
    record.forced_info = INFO_W'(user_bits % info_bits);
    record.profile = profile_of[profile];
    record.number = next_number;
    next_number++;
    gating_of[frame] = '{skipped: 1'b0, marked: 1'b0};
    frames_made++;
    frames_per_k[profile_of[profile].ksel]++;
    if (profile_irregular(profile)) irregular_frames++;
    last_frame = frame;
    last_frame_start = plan.size();

    for (int slot = 0; slot < length; slot++) begin
      plan_t entry;
      entry.kind = SLOT_FRAME;
      entry.frame = frame;
      entry.slot = slot;
      entry.tag = '0;
      entry.tag.valid = 1'b1;
      entry.tag.first = slot == 0;
      entry.tag.last = slot == length - 1;
      entry.tag.index = SLOT_INDEX_W'(slot);
      if (slot == length - 1) begin
        entry.tag.tlast_early   = 1'(tb_random(2));
        entry.tag.tlast_missing = 1'(tb_random(2));
      end
      entry.record = slot == 0 ? record : '0;
      entry.stage_record = entry.record;
      entry.marks = '0;
      entry.advance_percent = advance_percent;
      entry.arm = -1;
      plan.push_back(entry);
    end
  endtask

  function automatic int random_shorten(int profile, int length);
    int memory = tb_profile_memory(profile);
    int info_bits = int'(info_bits_of(profile_of[profile].ksel));
    int capacity = (length > memory ? length - memory : 0) * info_bits;
    int choice = tb_random(4);
    case (choice)
      0: return 0;
      1: return capacity;
      2: return capacity == 0 ? 0 : capacity - tb_random(capacity < 300 ? capacity : 300);
      default: return tb_random(capacity + 1);
    endcase
  endfunction

  function automatic int pick(ref int list[$]);
    return list[tb_random(list.size())];
  endfunction

  // A regular profile whose memory differs from the given one, if a few draws find one
  function automatic int pick_other_memory(int memory);
    int profile = pick(profile_list);
    for (int attempt = 0; attempt < 20; attempt++) begin
      if (tb_profile_memory(profile) != memory && !profile_irregular(profile)) break;
      profile = pick(profile_list);
    end
    return profile;
  endfunction

  // +short keeps every directed case but fewer of each, for slow simulators
  task automatic build_plan();
    /*verilator no_inline_task*/
    int all_profiles[$];
    bit short_plan = $test$plusargs("short");
    int noiseless_lengths = short_plan ? 1 : 2;
    int alternating_frames = short_plan ? 12 : 24;
    int minimum_frames = short_plan ? 24 : 40;
    int random_frames = short_plan ? 6 : 24;
    int irregular_pairs = short_plan ? 8 : 16;
    all_profiles = profile_list;
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < alternate_list[side].size(); n++) begin
        all_profiles.push_back(alternate_list[side][n]);
      end
    end
    foreach (irregular_list[n]) begin
      if (!(irregular_list[n] inside {profile_list})) all_profiles.push_back(irregular_list[n]);
    end

    // Old slots in the window from frames before the ones that matter
    add_empty(8, 60);
    for (int n = 0; n < 3; n++) begin
      int profile = pick(all_profiles);
      int length = MIN_FRAME + tb_random(100);
      add_frame(profile, length, random_shorten(profile, length), 0, 70);
      add_gap(3, 70);
    end

    // Noiseless frames from just past the memory, through the frame-end region
    foreach (all_profiles[n]) begin
      int profile = all_profiles[n];
      int memory = tb_profile_memory(profile);
      int first = memory + 1 > MIN_FRAME ? memory + 1 : MIN_FRAME;
      for (int step = 0; step < noiseless_lengths; step++) begin
        int length = first + step * (1 + tb_random(4));
        add_frame(profile, length, random_shorten(profile, length), 1, 85);
        add_gap(2, 85);
      end
      add_frame(profile, 2 * memory + 20 + tb_random(60), 0, 1, 85);
      add_gap(2, 85);
    end

    // Columns alternating between having and lacking a delay-0 tap, back to back
    for (int n = 0; n < alternating_frames; n++) begin
      int profile = pick(alternate_list[n%2]);
      int length = 32 + tb_random(40);
      add_frame(profile, length, random_shorten(profile, length), int'(n % 3 == 0), 75);
    end
    add_gap(4, 75);

    // 32-slot frames of alternating profiles, no gaps
    for (int n = 0; n < minimum_frames; n++) begin
      int profile = n % 2 == 0 ? pick(alternate_list[0]) : pick(profile_list);
      add_frame(profile, MIN_FRAME, random_shorten(profile, MIN_FRAME), 0, 100);
    end
    add_gap(4, 70);

    // Irregular frames back to back with regular frames of another memory, both shortened
    for (int n = 0; n < irregular_pairs; n++) begin
      int irregular = pick(irregular_list);
      int regular = pick_other_memory(tb_profile_memory(irregular));
      int length = MIN_FRAME + tb_random(80);
      add_frame(irregular, length, random_shorten(irregular, length), int'(n % 3 == 0), 100);
      length = MIN_FRAME + tb_random(80);
      add_frame(regular, length, random_shorten(regular, length), 0, 100);
    end
    add_gap(4, 70);

    // Irregular frames no longer than their memory, which carry no data
    foreach (irregular_list[n]) begin
      int profile = irregular_list[n];
      int memory = tb_profile_memory(profile);
      if (memory >= int'(MIN_FRAME)) begin
        add_frame(profile, MIN_FRAME + tb_random(memory - MIN_FRAME + 1), 0, 1, 90);
        add_gap(1, 90);
      end
    end

    // Random frames, random gaps and stalls
    for (int n = 0; n < random_frames; n++) begin
      int profile = pick(all_profiles);
      int length = tb_random(5) == 0 ? 200 + tb_random(300) : MIN_FRAME + tb_random(120);
      add_frame(profile, length, random_shorten(profile, length), int'(tb_random(4) == 0),
                40 + tb_random(61));
      add_gap(tb_random(3) == 0 ? 6 : 1, 60);
    end
    add_empty(8, 50);
  endtask


  // Window memory ECC runs: +ecc=single, double or silent. Each injection is armed in a gap before
  // the frame that takes it, or just before the record of a frame's last slot, and the next one
  // only after the exit of the slot that holds the flipped word.
  localparam int unsigned CONTROL_DATA_W = $bits(slot_tag_t) + 1 + TAG_W + $bits(ecc_flags_t);
  localparam int unsigned ARM_GAP = 12;
  localparam int unsigned EPISODE_SLOTS = WINDOW + 24;

  string ecc_mode;
  injection_t injections[$];
  int owner_injection[int];
  int arm_pending = -1;
  int current_injection = -1;

  function automatic int window_address(int index);
    return (index + 1) % int'(WINDOW);
  endfunction

  function automatic int data_width(ecc_memory_e memory, int bank);
    case (memory)
      ECC_WINDOW: return int'(part_lanes(bank / RESIDUES) * POST_W);
      ECC_RECORD: return int'(RECORD_DATA_W);
      default: return int'(CONTROL_DATA_W);
    endcase
  endfunction

  function automatic int stored_width(ecc_memory_e memory, int bank);
    int data = data_width(memory, bank);
    return data + int'(hv_prim_pkg::secded_check_bits(data));
  endfunction

  // A window bank whose words hold the given number of data bits, or -1
  function automatic int window_bank(int width);
    int banks[$];
    for (int bank = 0; bank < int'(ECC_WINDOW_BANKS); bank++) begin
      if (data_width(ECC_WINDOW, bank) == width) banks.push_back(bank);
    end
    return banks.size() == 0 ? -1 : banks[tb_random(banks.size())];
  endfunction

  function automatic injection_t new_injection(ecc_memory_e memory, int bank, int first_bit,
                                               int second_bit, bit double_flip);
    injection_t injection;
    injection.memory = memory;
    injection.bank = bank;
    injection.first_bit = first_bit;
    injection.second_bit = second_bit;
    injection.double_flip = double_flip;
    injection.stalled = 1'b0;
    injection.last_slot = 1'b0;
    injection.owner_frame = -1;
    injection.owner_slot = 0;
    injection.flagged_slot = -1;
    injection.flags = '0;
    injection.fatal = 1'b0;
    injection.place_bank = 0;
    injection.place_address = 0;
    injection.data_changed = 1'b0;
    injection.applied = 0;
    injection.corrected = 0;
    injection.uncorrectable = 0;
    injection.fatals = 0;
    injection.captured = 1'b0;
    injection.capture = '0;
    return injection;
  endfunction

  // One flipped bit anywhere in the stored word
  function automatic injection_t one_flip(ecc_memory_e memory, int bank);
    return new_injection(memory, bank, tb_random(stored_width(memory, bank)), 0, 1'b0);
  endfunction

  // Two flipped bits, both below or both at and above the data width
  function automatic injection_t two_flips(ecc_memory_e memory, int bank, bit in_data);
    int low = in_data ? 0 : data_width(memory, bank);
    int count = in_data ? data_width(memory, bank) : stored_width(memory, bank) - low;
    int first = tb_random(count);
    int second = (first + 1 + tb_random(count - 1)) % count;
    return new_injection(memory, bank, low + first, low + second, 1'b1);
  endfunction

  // The first tap of the frame that reads slot of column, or the exit
  function automatic int first_reader(int profile, int length, int slot, int column);
    int reader = slot;
    int nearest = 0;
    for (int row = 0; row < ROWS; row++) begin
      int delay = int'(profile_of[profile].delay[row][column]);
      if (delay != 0 && slot + delay < length && (nearest == 0 || delay < nearest)) begin
        nearest = delay;
        reader  = slot + delay;
      end
    end
    return reader;
  endfunction

  // Owner, place and report of an injection whose owning frame was just added
  task automatic expect_injection(ref injection_t injection, input int profile, int length);
    /*verilator no_inline_task*/
    int width = stored_width(injection.memory, injection.bank);
    int data = data_width(injection.memory, injection.bank);
    int flips = 0;
    bit in_data = 1'b0;
    bit counted = injection.memory != ECC_RECORD || record_has_reader;
    int arm_index;

    if (injection.first_bit < width) begin
      flips++;
      in_data |= injection.first_bit < data;
    end
    if (injection.double_flip && injection.second_bit != injection.first_bit &&
        injection.second_bit < width) begin
      flips++;
      in_data |= injection.second_bit < data;
    end

    injection.owner_frame = last_frame;
    if (injection.memory == ECC_WINDOW) begin
      int residue = injection.bank % RESIDUES;
      int column = int'(part_column(injection.bank / RESIDUES, profile_of[profile].ksel));
      injection.owner_slot = 0;
      while (window_address(
          last_frame_start + injection.owner_slot
      ) % RESIDUES != residue) begin
        injection.owner_slot++;
      end
      injection.flagged_slot  = first_reader(profile, length, injection.owner_slot, column);
      injection.place_address = window_address(last_frame_start + injection.owner_slot) / RESIDUES;
    end else begin
      injection.owner_slot = injection.last_slot ? length - 1 : 0;
      injection.flagged_slot = injection.owner_slot;
      injection.place_address = window_address(last_frame_start + injection.owner_slot);
    end
    injection.place_bank = injection.memory == ECC_CONTROL ? 0 : injection.bank;
    if (!counted || flips == 0) injection.flagged_slot = -1;
    injection.flags.corrected = counted && flips == 1;
    injection.flags.uncorrectable = counted && flips == 2;
    injection.fatal = injection.flags.uncorrectable && injection.memory == ECC_CONTROL;
    injection.data_changed = flips == 2 && in_data;
    if (injection.memory == ECC_CONTROL && injection.data_changed) begin
      $display("a control injection may not change the slot's fields in this test");
      errors++;
    end
    if (injection.data_changed) tb_frame_excuse(last_frame);
    // A frame's last record is taken when armed in the advance that checks the slot before it
    arm_index = injection.last_slot ? last_frame_start + length - 1 + 6 : last_frame_start - 1;
    plan[arm_index].arm = injections.size();
    owner_injection[last_frame] = injections.size();
    injections.push_back(injection);
  endtask

  // Random frames and gaps up to the given plan size
  task automatic add_filler(int size);
    /*verilator no_inline_task*/
    while (plan.size() < size) begin
      int profile = pick(profile_list);
      int length = MIN_FRAME + tb_random(60);
      add_frame(profile, length, random_shorten(profile, length), 0, 80);
      add_gap(3, 80);
    end
  endtask

  // An injection taken by a frame of the given profile and length, or by any profile
  task automatic add_injection(injection_t injection, int profile = -1, int length = 0);
    /*verilator no_inline_task*/
    int start;
    if (profile < 0) profile = pick(profile_list);
    if (length == 0) length = MIN_FRAME + tb_random(60);
    if (!injection.last_slot) add_empty(ARM_GAP, 80);
    start = plan.size();
    add_frame(profile, length, random_shorten(profile, length), 0, 85);
    if (injection.last_slot) add_empty(ARM_GAP, 85);
    expect_injection(injection, profile, length);
    add_filler(start + injection.owner_slot + EPISODE_SLOTS);
  endtask

  // An irregular profile and a window bank whose word is first read by an absent entry's tap
  task automatic add_absent_injection();
    /*verilator no_inline_task*/
    int choices [$];
    int choice;
    int profile;
    int part;
    int delay;
    foreach (irregular_list[n]) begin
      int candidate = irregular_list[n];
      for (int bank_part = 0; bank_part < int'(PARTS); bank_part++) begin
        int column = int'(part_column(bank_part, profile_of[candidate].ksel));
        int nearest = 0;
        int nearest_row = 0;
        for (int row = 0; row < ROWS; row++) begin
          int entry_delay = int'(profile_of[candidate].delay[row][column]);
          if (entry_delay != 0 && (nearest == 0 || entry_delay < nearest)) begin
            nearest = entry_delay;
            nearest_row = row;
          end
        end
        if (nearest != 0 && !entry_present(
                profile_of[candidate].rotation[nearest_row][column]
            )) begin
          choices.push_back(candidate * int'(PARTS) + bank_part);
        end
      end
    end
    if (choices.size() == 0) begin
      $display("no irregular profile has a part first read by an absent entry");
      errors++;
      return;
    end
    choice = choices[tb_random(choices.size())];
    profile = choice / int'(PARTS);
    part = choice % int'(PARTS);
    delay = tb_profile_memory(profile) + 1;
    $display("absent entry: profile %0d, part %0d", profile, part);
    add_injection(one_flip(ECC_WINDOW, RESIDUES * part + tb_random(RESIDUES)), profile,
                  MIN_FRAME + delay + tb_random(20));
  endtask

  task automatic build_ecc_plan();
    /*verilator no_inline_task*/
    injection_t injection;
    int widths[$] = '{16, 32, 48};

    add_empty(8, 60);
    for (int n = 0; n < 3; n++) begin
      int profile = pick(profile_list);
      int length = MIN_FRAME + tb_random(100);
      add_frame(profile, length, random_shorten(profile, length), 0, 70);
      add_gap(3, 70);
    end
    add_filler(plan.size() + EPISODE_SLOTS);

    case (ecc_mode)
      "single": begin
        foreach (widths[n]) begin
          int bank = window_bank(widths[n]);
          if (bank < 0) continue;
          injection = one_flip(ECC_WINDOW, bank);
          injection.stalled = n == 0;
          add_injection(injection);
        end
        injection = one_flip(ECC_WINDOW, window_bank(16));
        injection.double_flip = 1'b1;
        injection.second_bit = injection.first_bit;
        add_injection(injection);
        injection = one_flip(ECC_WINDOW, window_bank(16));
        injection.first_bit = stored_width(ECC_WINDOW, injection.bank) +
            tb_random((1 << ECC_BIT_W) - stored_width(ECC_WINDOW, injection.bank));
        add_injection(injection);
        add_absent_injection();
        injection = one_flip(ECC_RECORD, tb_random(RECORD_CODEWORDS));
        injection.stalled = 1'b1;
        add_injection(injection);
        injection = one_flip(ECC_RECORD, tb_random(RECORD_CODEWORDS));
        injection.last_slot = 1'b1;
        add_injection(injection);
        add_injection(one_flip(ECC_CONTROL, 0));
        injection = one_flip(ECC_CONTROL, 0);
        injection.last_slot = 1'b1;
        add_injection(injection);
      end
      "double": begin
        foreach (widths[n]) begin
          int bank = window_bank(widths[n]);
          if (bank < 0) continue;
          add_injection(two_flips(ECC_WINDOW, bank, 1'b1));
        end
        add_injection(two_flips(ECC_WINDOW, window_bank(16), 1'b0));
        add_injection(one_flip(ECC_WINDOW, window_bank(16)));
        add_injection(two_flips(ECC_RECORD, tb_random(RECORD_CODEWORDS), 1'b1));
        injection = two_flips(ECC_RECORD, tb_random(RECORD_CODEWORDS), 1'b0);
        injection.last_slot = 1'b1;
        add_injection(injection);
        // Fatal, so last; its flips leave the fields as stored
        add_injection(two_flips(ECC_CONTROL, 0, 1'b0));
      end
      "silent": begin
        add_injection(one_flip(ECC_RECORD, tb_random(RECORD_CODEWORDS)));
        add_injection(two_flips(ECC_RECORD, tb_random(RECORD_CODEWORDS), 1'b1));
        injection = one_flip(ECC_RECORD, tb_random(RECORD_CODEWORDS));
        injection.last_slot = 1'b1;
        add_injection(injection);
        add_injection(one_flip(ECC_WINDOW, window_bank(16)));
        add_injection(one_flip(ECC_CONTROL, 0));
      end
      default: begin
        $display("unknown ECC run %s", ecc_mode);
        errors++;
      end
    endcase
    add_empty(8, 50);
  endtask

  // Stage gating runs: +gate. Directed cases drive the single stage's mark channels around a
  // frame's push, and mixed gated and ungated frames settle in different stages of the chain.
  typedef enum int {
    GATE_MARKED_IN,
    GATE_MARK_AT_PUSH,
    GATE_MARK_BEFORE_MARKED_IN,
    GATE_MARK_BEFORE,
    GATE_MARK_AFTER_PUSH,
    GATE_MARK_HELD,
    GATE_MARK_AT_DEPARTURE,
    GATE_MARK_AFTER_DEPARTURE,
    GATE_OTHER_NUMBER,
    GATE_UNGATED_MARKED,
    GATE_UNMARKED,
    GATE_CASES
  } gate_case_e;

  int gate_cases[GATE_CASES];

  // A mark of the given number in the advance of plan entry index, on a channel still free there
  task automatic add_mark(int index, frame_number_t number);
    /*verilator no_inline_task*/
    int channel = tb_random(MARK_CHANNELS);
    if (index < 0) return;
    while (plan.size() <= index) add_empty(1, 80);
    for (
        int attempt = 0; attempt < MARK_CHANNELS && plan[index].marks[channel].valid; attempt++
    ) begin
      channel = (channel + 1) % MARK_CHANNELS;
    end
    if (plan[index].marks[channel].valid) begin
      $display("no free mark channel at plan entry %0d", index);
      errors++;
      return;
    end
    plan[index].marks[channel] = '{valid: 1'b1, number: number};
  endtask

  // A number that no held record carries: the frames around the current one are numbered in turn
  function automatic frame_number_t far_number();
    return next_number + frame_number_t'(2 ** (FRAME_NUMBER_W - 1));
  endfunction

  // Gaps with error markers that come in marked and meet marks of their own
  task automatic add_gate_gap(int longest, int advance_percent);
    /*verilator no_inline_task*/
    int start = plan.size();
    add_gap(longest, advance_percent);
    for (int index = start; index < plan.size(); index++) begin
      if (plan[index].kind == SLOT_MARKER) begin
        plan[index].stage_record.marked  = 1'(tb_random(2));
        plan[index].stage_record.skipped = stage_count_t'(tb_random(STAGES));
        if (tb_random(2) == 0) add_mark(index, far_number());
        if (tb_random(2) == 0) add_mark(index, far_number() + 1'b1);
      end
    end
  endtask

  task automatic add_gate_case(gate_case_e kind, int gated, int ungated, int length, int noiseless,
                               int advance_percent);
    /*verilator no_inline_task*/
    int profile = kind == GATE_UNGATED_MARKED ? ungated : gated;
    int first;
    frame_number_t number;
    bit skip = 1'b0;
    bit marked = 1'b1;
    add_frame(profile, length, random_shorten(profile, length), noiseless, advance_percent);
    first = last_frame_start;
    number = plan[first].record.number;
    plan[first].stage_record.skipped = stage_count_t'(tb_random(STAGES - 1));
    case (kind)
      GATE_MARKED_IN: begin
        plan[first].stage_record.marked = 1'b1;
        skip = 1'b1;
      end
      GATE_MARK_AT_PUSH: begin
        add_mark(first, number);
        skip = 1'b1;
      end
      GATE_MARK_BEFORE_MARKED_IN: begin
        add_mark(first - 1, number);
        plan[first].stage_record.marked = 1'b1;
        skip = 1'b1;
      end
      GATE_MARK_BEFORE: begin
        add_mark(first - 1, number);
        marked = 1'b0;
      end
      GATE_MARK_AFTER_PUSH: add_mark(first + 1, number);
      GATE_MARK_HELD: add_mark(first + 2 + tb_random(int'(STAGE_LATENCY) - 3), number);
      GATE_MARK_AT_DEPARTURE: add_mark(first + int'(STAGE_LATENCY) - 1, number);
      GATE_MARK_AFTER_DEPARTURE: begin
        add_mark(first + int'(STAGE_LATENCY) + tb_random(2), number);
        marked = 1'b0;
      end
      GATE_OTHER_NUMBER: begin
        add_mark(first, far_number());
        marked = 1'b0;
      end
      GATE_UNGATED_MARKED: begin
        if (tb_random(2) == 0) plan[first].stage_record.marked = 1'b1;
        else add_mark(first, number);
      end
      default: marked = 1'b0;
    endcase
    if (skip) tb_frame_skip(last_frame);
    gating_of[last_frame] = '{skipped: skip, marked: marked};
    gate_cases[kind]++;
  endtask

  task automatic build_gate_plan();
    /*verilator no_inline_task*/
    bit short_plan = $test$plusargs("short");
    int rounds = short_plan ? 2 : 5;
    int chain_frames = short_plan ? 12 : 40;
    int longest = LAYOUT ? 520 : 880;
    int regular[$];
    int gated[$];
    foreach (profile_list[n]) begin
      if (!profile_irregular(profile_list[n])) regular.push_back(profile_list[n]);
    end
    foreach (regular[n]) gated.push_back(gated_twin(regular[n]));
    foreach (irregular_list[n]) begin
      regular.push_back(irregular_list[n]);
      gated.push_back(gated_twin(irregular_list[n]));
    end

    add_empty(8, 60);
    for (int n = 0; n < 3; n++) begin
      int choice = tb_random(regular.size());
      add_frame(regular[choice], MIN_FRAME + tb_random(100), 0, 0, 70);
      add_gap(3, 70);
    end

    // Each case on frames of every kind, with gaps, error markers and stalls, and sometimes back
    // to back
    for (int round = 0; round < rounds; round++) begin
      for (int kind = 0; kind < GATE_CASES; kind++) begin
        int choice = tb_random(regular.size());
        int length = tb_random(
            4
        ) == 0 ? int'(STAGE_LATENCY) + tb_random(
            60
        ) : MIN_FRAME + tb_random(
            60
        );
        int percent = 50 + tb_random(51);
        add_gate_case(gate_case_e'(kind), gated[choice], regular[choice], length, int'(tb_random(2
                      ) == 0), percent);
        if (tb_random(3) != 0) add_gate_gap(3, percent);
      end
    end
    add_gate_gap(6, 70);

    // Gated and ungated frames through the chain, of lengths that the skip rule tells apart,
    // noiseless and noisy, back to back and with stalls
    for (int n = 0; n < chain_frames; n++) begin
      int choice = tb_random(regular.size());
      int profile = tb_random(4) == 0 ? regular[choice] : gated[choice];
      int length = tb_random(
          3
      ) == 0 ? MIN_FRAME + tb_random(
          longest - int'(MIN_FRAME)
      ) : MIN_FRAME + tb_random(
          100
      );
      add_frame(profile, length, random_shorten(profile, length), int'(tb_random(3) == 0),
                60 + tb_random(41));
      if (tb_random(2) == 0) add_gate_gap(2, 80);
    end
    add_empty(8, 50);
  endtask

  // Drive and check. The inner stages of the chain are checked with +links and in gating runs.
  int interval;
  bit stepped;
  bit running;
  bit gate_mode;
  bit check_links;
  int stage_slots;
  int chain_slots;
  int link_slots;
  int settled_checked;
  int chain_settled_checked;

  // Frames by the lowest chain stage that settled them (the first entry for none), and skipped
  // frames by the distance from that stage to the first one that skipped them
  int settled_in[STAGES+1];
  int skip_distance[STAGES+1];

  function automatic void count_frame(int frame);
    int settled = -1;
    int first_skip = -1;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (tb_frame_chain_processed(frame, stage) == 0) begin
        if (first_skip < 0) first_skip = stage;
      end else if (tb_frame_chain_settles(frame, stage) != 0 && settled < 0) begin
        settled = stage;
      end
    end
    settled_in[settled+1]++;
    if (first_skip >= 0) skip_distance[first_skip-settled]++;
  endfunction

  // Past the end of the schedule the chain only drains, so it advances in every cycle
  function automatic plan_t entry_at(int index);
    plan_t entry;
    if (index >= 0 && index < plan.size()) return plan[index];
    entry.kind = SLOT_EMPTY;
    entry.frame = -1;
    entry.slot = 0;
    entry.tag = '0;
    entry.record = '0;
    entry.stage_record = '0;
    entry.marks = '0;
    entry.advance_percent = 100;
    entry.arm = -1;
    return entry;
  endfunction

  // Flags that earlier stages found on a slot: none on a frame that takes an injection
  function automatic ecc_flags_t entry_ecc(int index);
    plan_t entry = entry_at(index);
    int unsigned mixed = index;
    mixed *= 32'd2654435761;
    if (entry.kind == SLOT_FRAME && owner_injection.exists(entry.frame)) return '0;
    return ecc_flags_t'(mixed >> 30);
  endfunction

  // A slot leaves with its incoming flags, and with more only from the read of a flipped word
  ecc_flags_t found_flags[int][int];

  function automatic int check_exit_flags(int index, ecc_flags_t flags);
    plan_t entry;
    ecc_flags_t incoming;
    ecc_flags_t found;
    if (index < 0) begin
      if (flags != '0) begin
        $display("stage interval %0d: flags %b on an exit that reads nothing", interval, flags);
        return 1;
      end
      return 0;
    end
    entry = entry_at(index);
    incoming = entry_ecc(index);
    found = flags & ~incoming;
    if ((flags & incoming) != incoming) begin
      $display("stage interval %0d: flags %b lost the incoming %b", interval, flags, incoming);
      return 1;
    end
    if (found == '0) return 0;
    if (entry.kind == SLOT_FRAME && owner_injection.exists(entry.frame)) begin
      found_flags[entry.frame][entry.slot] = found;
      return 0;
    end
    $display("stage interval %0d: flags %b on a slot that owns no flipped word", interval, flags);
    return 1;
  endfunction

  // The stage without ECC leaves a frame slot exactly like the stage under test, except where a
  // double flip changed the data. Empty slots carry whatever the window and the record queue held.
  function automatic int check_plain(int index);
    plan_t entry = entry_at(index);
    bit frame_slot = index >= 0 && entry.kind == SLOT_FRAME;
    bit excused = frame_slot && owner_injection.exists(
        entry.frame
    ) && injections[owner_injection[entry.frame]].data_changed;
    if (plain_out.tag !== stage_out.tag || plain_out.record_valid !== stage_out.record_valid ||
        (stage_out.record_valid && plain_out.record !== stage_out.record) ||
        plain_out.ecc !== '0 || (frame_slot && !excused &&
        (plain_out.posterior !== stage_out.posterior || plain_out.check !== stage_out.check))) begin
      $display("plain interval %0d: the stage without ECC left a different slot", interval);
      return 1;
    end
    return 0;
  endfunction

  task automatic present(int index);
    plan_t entry;
    bit [POST_BITS-1:0] stage_posterior;
    bit [CHECK_BITS-1:0] stage_check;
    bit [POST_BITS-1:0] chain_posterior;
    bit [CHECK_BITS-1:0] chain_check;
    entry = entry_at(index);
    if (entry.kind == SLOT_FRAME) begin
      tb_slot_stimulus(entry.frame, entry.slot, stage_posterior, stage_check, chain_posterior);
    end else begin
      tb_slot_junk(stage_posterior, stage_check);
      tb_slot_junk(chain_posterior, chain_check);
    end
    stage_in.tag = entry.tag;
    stage_in.posterior = stage_posterior;
    stage_in.check = stage_check;
    stage_in.record_valid = entry.kind != SLOT_EMPTY && (entry.kind == SLOT_MARKER || entry.slot == 0);
    stage_in.record = entry.stage_record;
    stage_marks = entry.marks;
    stage_in.ecc = entry_ecc(index);
    chain_in.tag = entry.tag;
    chain_in.posterior = chain_posterior;
    chain_in.check = '0;
    chain_in.record_valid = stage_in.record_valid;
    chain_in.record = entry.record;
    chain_in.ecc = '0;
    if (entry.arm >= 0) arm_pending = entry.arm;
  endtask

  // The record that leaves the single stage (link 0) or chain stage link - 1 with a frame's first
  // slot: marked as the stage or the chain should have marked it, and counting the stages that
  // skipped the frame
  function automatic frame_record_t expected_record(plan_t entry, int link);
    frame_record_t record;
    if (link == 0) begin
      record = entry.stage_record;
      record.marked = gating_of[entry.frame].marked;
      record.skipped = entry.stage_record.skipped + stage_count_t'(gating_of[entry.frame].skipped);
    end else begin
      record = entry.record;
      record.marked = tb_frame_chain_marked(entry.frame, link - 1) != 0;
      for (int stage = 0; stage < link; stage++) begin
        record.skipped += stage_count_t'(tb_frame_chain_processed(entry.frame, stage) == 0);
      end
    end
    return record;
  endfunction

  function automatic int check_slot(string path, int index, int link, slot_tag_t tag,
                                    posterior_slot_t posterior, check_record_t check,
                                    logic record_valid, frame_record_t record);
    plan_t entry;
    frame_record_t expected;
    int found = 0;
    if (index < 0) begin
      if (tag.valid || record_valid) begin
        $display("%s interval %0d: slot before any input, tag %p", path, interval, tag);
        found++;
      end
      return found;
    end
    entry = entry_at(index);
    if (tag !== entry.tag) begin
      $display("%s interval %0d: tag %p, expected %p", path, interval, tag, entry.tag);
      found++;
    end
    case (entry.kind)
      SLOT_EMPTY: begin
        if (record_valid !== 1'b0) begin
          $display("%s interval %0d: record_valid on an empty slot", path, interval);
          found++;
        end
      end
      SLOT_MARKER: begin
        if (record_valid !== 1'b1 || record.error !== 1'b1 || record.tag !== entry.record.tag ||
            record.marked !== 1'b0 || record.skipped !== '0) begin
          $display(
              "%s interval %0d: error marker left as record_valid %b, error %b, tag %h, marked %b, skipped %0d",
              path, interval, record_valid, record.error, record.tag, record.marked,
              record.skipped);
          found++;
        end
      end
      default: begin
        if (record_valid !== (entry.slot == 0)) begin
          $display("%s interval %0d: record_valid %b on slot %0d", path, interval, record_valid,
                   entry.slot);
          found++;
        end else if (entry.slot == 0) begin
          expected = expected_record(entry, link);
          if (record !== expected) begin
            $display(
                "%s interval %0d: frame %0d record changed: number %0d marked %b skipped %0d, expected %0d %b %0d",
                path, interval, entry.frame, record.number, record.marked, record.skipped,
                expected.number, expected.marked, expected.skipped);
            found++;
          end
        end
        found += tb_slot_check(entry.frame, entry.slot, link, posterior, check);
        if (link == 0) stage_slots++;
        else if (link == int'(STAGES)) chain_slots++;
        else link_slots++;
        if (link == int'(STAGES) && entry.tag.last) begin
          count_frame(entry.frame);
          found += tb_frame_finish(entry.frame, int'(check_links));
        end
      end
    endcase
    return found;
  endfunction

  // A stage's verdict on the frame whose last slot it sampled MARK_STAGE_STEPS advances ago. The
  // output of the advance that sampled interval i is checked at interval i + 1. Stage -1 is the
  // single stage, whose verdict is not checked after a double flip changed its data.
  localparam int unsigned SETTLED_DELAY = MARK_STAGE_STEPS + 1;

  function automatic int check_settled(string path, int index, int stage, mark_t settled,
                                       bit plain_stage = 1'b0);
    plan_t entry = entry_at(index);
    bit expected = 1'b0;
    frame_number_t number = '0;
    if (index >= 0 && entry.kind == SLOT_FRAME && entry.tag.last) begin
      if (stage < 0) begin
        if (!plain_stage && tb_frame_excused(entry.frame) != 0) return 0;
        expected = tb_frame_stage_settles(entry.frame) != 0;
        number   = plan[index-entry.slot].stage_record.number;
      end else begin
        expected = tb_frame_chain_settles(entry.frame, stage) != 0;
        number   = plan[index-entry.slot].record.number;
      end
    end
    if (settled.valid !== expected || (expected && settled.number !== number)) begin
      $display("%s interval %0d: settled %b number %0d, expected %b number %0d", path, interval,
               settled.valid, settled.number, expected, number);
      return 1;
    end
    if (expected && stage < 0 && !plain_stage) settled_checked++;
    if (expected && stage >= 0) chain_settled_checked++;
    return 0;
  endfunction

  task automatic check_outputs();
    errors += check_exit_flags(interval - int'(STAGE_LATENCY), stage_out.ecc);
    errors += check_plain(interval - int'(STAGE_LATENCY));
    if (chain_out.ecc !== '0) begin
      $display("chain interval %0d: flags %b", interval, chain_out.ecc);
      errors++;
    end
    errors += check_slot(
        "stage",
        interval - int'(STAGE_LATENCY),
        0,
        stage_out.tag,
        stage_out.posterior,
        stage_out.check,
        stage_out.record_valid,
        stage_out.record
    );
    errors += check_slot(
        "chain",
        interval - int'(CHAIN_LATENCY),
        STAGES,
        chain_out.tag,
        chain_out.posterior,
        chain_out.check,
        chain_out.record_valid,
        chain_out.record
    );
    if (check_links) begin
      for (int link = 1; link < STAGES; link++) begin
        errors += check_slot(
            $sformatf(
                "chain stage %0d", link - 1
            ),
            interval - link * int'(STAGE_LATENCY),
            link,
            link_tag[link],
            link_posterior[link],
            link_check[link],
            link_record_valid[link],
            link_record[link]
        );
      end
    end
    errors += check_settled("stage", interval - int'(SETTLED_DELAY), -1, stage_settled);
    errors += check_settled("plain", interval - int'(SETTLED_DELAY), -1, plain_settled, 1'b1);
    for (int stage = 0; stage < STAGES; stage++) begin
      errors += check_settled(
          $sformatf(
              "chain stage %0d", stage
          ),
          interval - stage * int'(STAGE_LATENCY) - int'(SETTLED_DELAY),
          stage,
          chain_settled[stage]
      );
    end
  endtask

  // Injections: one arm pulse each, in the cycle the injection asks for
  task automatic try_arm();
    injection_t injection = injections[arm_pending];
    bit ready = injection.last_slot ? advance_q : injection.stalled ? !advance_q : 1'b1;
    if (!ready) return;
    if (current_injection >= 0 && injections[current_injection].applied == 0) begin
      $display("injection %0d armed before injection %0d was applied", arm_pending,
               current_injection);
      errors++;
    end
    inject_arm = 1'b1;
    inject.stage = '0;
    inject.memory = injection.memory;
    inject.bank = ECC_BANK_W'(injection.bank);
    inject.first_bit = ECC_BIT_W'(injection.first_bit);
    inject.second_bit = ECC_BIT_W'(injection.second_bit);
    inject.double_flip = injection.double_flip;
    current_injection = arm_pending;
    arm_pending = -1;
  endtask

  always @(negedge clk) begin
    if (running) begin
      if (stepped) begin
        interval++;
        present(interval);
      end
      stepped = advance_q;
      if (advance_q) check_outputs();
      inject_arm = 1'b0;
      if (arm_pending >= 0) try_arm();
      flow.advance_next = tb_random(100) < entry_at(interval).advance_percent;
      if (arm_pending >= 0 && injections[arm_pending].stalled) flow.advance_next = 1'b0;
    end
  end

  // Events and applied pulses belong to the injection armed last
  always @(negedge clk) begin
    if (running) begin
      if (stage_event.corrected || stage_event.uncorrectable || stage_event.fatal) begin
        if (current_injection < 0) begin
          $display("interval %0d: ECC event %p with no injection", interval, stage_event);
          errors++;
        end else begin
          injections[current_injection].corrected += int'(stage_event.corrected);
          injections[current_injection].uncorrectable += int'(stage_event.uncorrectable);
          injections[current_injection].fatals += int'(stage_event.fatal);
          if (stage_event.uncorrectable && !injections[current_injection].captured) begin
            injections[current_injection].captured = 1'b1;
            injections[current_injection].capture  = stage_event;
          end
        end
      end
      if (stage_applied) begin
        if (current_injection < 0) begin
          $display("interval %0d: injection applied with none armed", interval);
          errors++;
        end else begin
          injections[current_injection].applied++;
        end
      end
      if (plain_applied !== 1'b0 || plain_event !== '0) begin
        $display("interval %0d: ECC output of the stage without ECC", interval);
        errors++;
      end
    end
  end

  // Each injection was applied once, counted as it should, and flagged its frame's slot only
  function automatic int check_injections();
    /*verilator no_inline_task*/
    int found = 0;
    foreach (injections[n]) begin
      injection_t injection = injections[n];
      int owner = injection.owner_frame;
      int flagged = 0;
      bit ok = 1'b1;
      string bits;
      string verdict;
      ecc_flags_t owner_flags[int];
      ok &= injection.applied == 1;
      ok &= injection.corrected == int'(injection.flags.corrected);
      ok &= injection.uncorrectable == int'(injection.flags.uncorrectable);
      ok &= injection.fatals == int'(injection.fatal);
      if (injection.flags.uncorrectable) begin
        ok &= injection.captured && injection.capture.memory == injection.memory &&
            int'(injection.capture.bank) == injection.place_bank &&
            int'(injection.capture.address) == injection.place_address;
      end
      if (found_flags.exists(owner)) owner_flags = found_flags[owner];
      foreach (owner_flags[slot]) begin
        ok &= slot == injection.flagged_slot && owner_flags[slot] == injection.flags;
        flagged++;
      end
      ok &= flagged == int'(injection.flagged_slot >= 0);
      bits = $sformatf("%0d", injection.first_bit);
      if (injection.double_flip) bits = $sformatf("%s and %0d", bits, injection.second_bit);
      if (injection.stalled) bits = {bits, ", armed in a stall"};
      if (injection.last_slot) bits = {bits, ", last slot"};
      verdict = ok ? "" : " WRONG";
      $display(
          "injection %0d: memory %0d bank %0d bit %s, frame %0d slot %0d, flagged slot %0d; applied %0d, corrected %0d, uncorrectable %0d, fatal %0d, place %0d/%0d (expected %0d/%0d)%s",
          n, injection.memory, injection.bank, bits, owner, injection.owner_slot,
          injection.flagged_slot, injection.applied, injection.corrected, injection.uncorrectable,
          injection.fatals, injection.capture.bank, injection.capture.address,
          injection.place_bank, injection.place_address, verdict);
      found += int'(!ok);
    end
    return found;
  endfunction

  // Directed cases and the chain's settling and skipping were all reached. A short run needs
  // fewer settling stages.
  function automatic int check_gate_coverage();
    /*verilator no_inline_task*/
    bit short_plan = $test$plusargs("short");
    bit narrow;
    int found = 0;
    int stages_settling = 0;
    int spans = 0;
    for (int kind = 0; kind < GATE_CASES; kind++) begin
      if (gate_cases[kind] == 0) begin
        $display("gating case %s not run", gate_case_e'(kind));
        found++;
      end
    end
    for (int stage = 0; stage < STAGES; stage++) stages_settling += int'(settled_in[stage+1] != 0);
    for (int distance = 2; distance <= STAGES; distance++) spans += skip_distance[distance];
    narrow = settled_checked == 0 || chain_settled_checked == 0;
    if (short_plan) narrow |= stages_settling < 2 || skip_distance[1] + spans == 0;
    else narrow |= stages_settling < 3 || skip_distance[1] == 0 || spans == 0;
    if (narrow) begin
      $display(
          "gating run too narrow: %0d stage and %0d chain verdicts, %0d settling stages, %0d and %0d frames skipped one and more stages after settling",
          settled_checked, chain_settled_checked, stages_settling, skip_distance[1], spans);
      found++;
    end
    return found;
  endfunction

  // +stop_at_error ends a run at its first error, for the mutant runs
  initial begin
    if ($test$plusargs("stop_at_error")) begin
      wait (errors != 0);
      $fatal(1, "stopped at the first error");
    end
  end

  initial begin
    longint seed;
    int cycles;
    string settled_text;
    string skipped_text;
    string cases_text;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_init(int'(LAYOUT), seed);
    errors = 0;
    if (!$value$plusargs("ecc=%s", ecc_mode)) ecc_mode = "";
    record_has_reader = ecc_mode != "silent";
    inject_arm = 1'b0;
    inject = '0;
    next_number = '0;
    gate_mode = $test$plusargs("gate");
    check_links = gate_mode || $test$plusargs("links");
    load_profile_files();
    make_profiles();
    if (gate_mode) build_gate_plan();
    else if (ecc_mode == "") build_plan();
    else build_ecc_plan();
    $display(
        "seed %0d: %0d profiles, %0d frames (K 6/12/18/24: %0d/%0d/%0d/%0d, %0d irregular), %0d slots",
        seed, profile_count, frames_made, frames_per_k[0], frames_per_k[1], frames_per_k[2],
        frames_per_k[3], irregular_frames, plan.size());

    rst_n = 1'b0;
    flow.advance_next = 1'b0;
    interval = 0;
    stepped = 1'b0;
    present(0);
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    cycles  = 0;
    while (interval < plan.size() + int'(CHAIN_LATENCY) + 2 && cycles < WATCHDOG_CYCLES) begin
      @(negedge clk);
      cycles++;
    end
    running = 1'b0;

    if (cycles >= WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles", cycles);
      errors++;
    end
    $display("%0d cycles, %0d advances, %0d stage slots and %0d chain slots checked", cycles,
             interval, stage_slots, chain_slots);
    $display("%0d inner chain slots, %0d stage and %0d chain stage verdicts checked", link_slots,
             settled_checked, chain_settled_checked);
    settled_text = "";
    skipped_text = "";
    foreach (settled_in[n]) settled_text = $sformatf("%s %0d", settled_text, settled_in[n]);
    foreach (skip_distance[n]) skipped_text = $sformatf("%s %0d", skipped_text, skip_distance[n]);
    $display("frames settled first in no stage and in stages 0 to %0d:%s", STAGES - 1,
             settled_text);
    $display("frames skipped 0 to %0d stages after settling:%s", STAGES, skipped_text);
    if (gate_mode) begin
      cases_text = "";
      foreach (gate_cases[n]) cases_text = $sformatf("%s %0d", cases_text, gate_cases[n]);
      $display("gating cases:%s", cases_text);
      errors += check_gate_coverage();
    end
    errors += check_injections();
    if (ecc_mode != "" && injections.size() == 0) begin
      $display("ECC run %s without injections", ecc_mode);
      errors++;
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
