// Cover points of the test plan, sampled at the ports
class tb_coverage;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;
  protected tb_scoreboard board;

  // Descriptor as accepted, with what the model says of its profile
  typedef struct {
    bit valid;
    bit irregular;
    int columns;
    int memory;
    int length;
    longint unsigned accepted;
    longint unsigned corrected;
    bit gated;
    int stages;
    int settled;
  } frame_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    bit full_magnitude;
  } packet_t;

  localparam int DECODER = 0;
  localparam int ENCODER = 1;

  // Error kinds, in the order the specification lists the descriptor rules
  localparam int ERROR_DISABLED = 1;
  localparam int ERROR_SHORT = 2;
  localparam int ERROR_LONG = 3;
  localparam int ERROR_SHORTEN = 4;
  localparam int ERROR_EARLY = 5;
  localparam int ERROR_MISSING = 6;

  localparam int STALL_LLR_GAP = 1;
  localparam int STALL_LLR_BACKPRESSURE = 2;
  localparam int STALL_INFO_GAP = 3;
  localparam int STALL_INFO_BACKPRESSURE = 4;
  localparam int STALL_EGRESS_MID_WINDOW = 5;
  localparam int EGRESS_HOLD = 32;

  localparam int COMMIT_OLD_BANK_DECODING = 1;
  localparam int COMMIT_REFUSED_RULE_1 = 2;
  localparam int COMMIT_REFUSED_RULE_2 = 3;
  localparam int COMMIT_REFUSED_RULE_3 = 4;
  localparam int COMMIT_REFUSED_RULE_4 = 5;
  localparam int LOCKED_ACTIVE_WRITE = 6;
  localparam int LOCKED_INACTIVE_WRITE = 7;
  localparam int COMMIT_REFUSED_RULE_5 = 8;
  localparam int COMMIT_REFUSED_RULE_6 = 9;
  localparam int COMMIT_REFUSED_RULE_7 = 10;

  localparam int RESET_BOTH_IN_FLIGHT = 1;
  localparam int FIRST_APB = 2;
  localparam int FIRST_DEC_DESC = 3;
  localparam int FIRST_LLR = 4;
  localparam int FIRST_ENC_DESC = 5;
  localparam int FIRST_ENC_IN = 6;

  // Sampled values
  int direction;
  int columns;
  int previous_columns;
  bit length_min;
  bit length_tail;
  bit length_tail_next;
  bit length_max;
  bit irregular;
  bit shortened;
  int bits_class;
  int shorten_class;

  // Every cover point by name, with its hits in this run. Verilator cannot write the coverage of
  // the hierarchical top-level model, so the points are counted here and printed at the end of the
  // run, where make coverage reads them.
  protected int unsigned hits[string];
  protected string points[$];

  protected function void add_point(string name);
    points.push_back(name);
    hits[name] = 0;
  endfunction

  protected function void hit(string name);
    if (!hits.exists(name)) $fatal(1, "cover point %s is not in the test plan", name);
    hits[name]++;
  endfunction

  function void report();
    foreach (points[n]) $display("cover %s %0d", points[n], hits[points[n]]);
  endfunction

  protected function void add_points();
    string directions[2] = '{"decoder", "encoder"};
    int degrees[4] = '{6, 12, 18, 24};
    string errors[6] = '{
        "disabled_profile",
        "length_below_32",
        "length_above_4096",
        "shorten_too_large",
        "tlast_early",
        "tlast_missing"
    };
    foreach (directions[d]) begin
      foreach (degrees[k]) add_point($sformatf("frame_%s_k%0d", directions[d], degrees[k]));
      add_point({"frame_", directions[d], "_n_32"});
      add_point({"frame_", directions[d], "_n_in_tail"});
      add_point({"frame_", directions[d], "_n_tail_plus_one"});
      add_point({"frame_", directions[d], "_n_4096"});
      add_point({"frame_", directions[d], "_b_zero"});
      add_point({"frame_", directions[d], "_b_one_beat"});
      add_point({"frame_", directions[d], "_b_beats"});
      add_point({"frame_", directions[d], "_s_none"});
      add_point({"frame_", directions[d], "_s_first_slot"});
      add_point({"frame_", directions[d], "_s_several_slots"});
      add_point({"frame_", directions[d], "_irregular_shortened"});
      add_point({"frame_", directions[d], "_irregular_n_in_tail"});
      foreach (errors[e]) add_point({"error_", directions[d], "_", errors[e]});
    end
    foreach (degrees[previous])
    foreach (degrees[next])
    add_point($sformatf("back_to_back_k%0d_k%0d", degrees[previous], degrees[next]));
    add_point("back_to_back_memory_change");
    add_point("back_to_back_irregular_regular_memory_change");
    add_point("stall_llr_gap_mid_frame");
    add_point("stall_llr_backpressure_mid_frame");
    add_point("stall_info_gap_mid_frame");
    add_point("stall_info_backpressure_mid_frame");
    add_point("stall_egress_mid_window");
    add_point("commit_old_bank_still_decoding");
    add_point("commit_refused_rule_1");
    add_point("commit_refused_rule_2");
    add_point("commit_refused_rule_3");
    add_point("commit_refused_rule_4");
    add_point("commit_refused_rule_5");
    add_point("commit_refused_rule_6");
    add_point("commit_refused_rule_7");
    add_point("commit_write_active_bank");
    add_point("commit_write_locked_inactive_bank");
    add_point("reset_frames_in_flight_both_directions");
    add_point("reset_first_cycle_apb");
    add_point("reset_first_cycle_dec_desc");
    add_point("reset_first_cycle_llr");
    add_point("reset_first_cycle_enc_desc");
    add_point("reset_first_cycle_enc_in");
    add_point("wrong_check_full_magnitude");
    for (int shift = 0; shift < SOFT_SHIFTS; shift++) add_point($sformatf("soft_shift_%0d", shift));
    add_point("soft_q_plus_7");
    add_point("soft_q_minus_7");
    add_point("soft_q_zero_on_hard_one");
    add_point("soft_streams_8_beats_apart");
    add_point("soft_held_until_credit_stop");
    add_point("soft_tlast_with_dec_tlast");
    add_point("ecc_fatal");
    for (int stage = 0; stage < DECODER_STAGES - 1; stage++)
    add_point($sformatf("gate_settled_in_stage_%0d", stage));
    for (int stage = 1; stage < DECODER_STAGES; stage++)
    add_point($sformatf("gate_skipped_by_stage_%0d", stage));
    for (int count = 1; count < DECODER_STAGES; count++)
    add_point($sformatf("gate_skipped_stages_%0d", count));
    add_point("gate_gated_after_ungated");
    add_point("gate_ungated_after_gated");
    add_point("gate_rule_mark_before_start");
    add_point("gate_rule_mark_after_start");
  endfunction

  protected function void count_frame();
    string prefix = direction == DECODER ? "frame_decoder" : "frame_encoder";
    string bits_names[3] = '{"zero", "one_beat", "beats"};
    string shorten_names[3] = '{"none", "first_slot", "several_slots"};
    hit($sformatf("%s_k%0d", prefix, columns));
    if (length_min) hit({prefix, "_n_32"});
    if (length_tail) hit({prefix, "_n_in_tail"});
    if (length_tail_next) hit({prefix, "_n_tail_plus_one"});
    if (length_max) hit({prefix, "_n_4096"});
    if (irregular && shortened) hit({prefix, "_irregular_shortened"});
    if (irregular && length_tail) hit({prefix, "_irregular_n_in_tail"});
    hit({prefix, "_b_", bits_names[bits_class]});
    // Class 3 is shortening inside one later data slot, which the plan does not name
    if (shorten_class < 3) hit({prefix, "_s_", shorten_names[shorten_class]});
  endfunction

  protected function void count_error(int dir, int kind);
    string names[6] = '{
        "disabled_profile",
        "length_below_32",
        "length_above_4096",
        "shorten_too_large",
        "tlast_early",
        "tlast_missing"
    };
    hit({dir == DECODER ? "error_decoder_" : "error_encoder_", names[kind-1]});
  endfunction

  protected function void count_stall(int kind);
    string names[5] = '{
        "llr_gap_mid_frame",
        "llr_backpressure_mid_frame",
        "info_gap_mid_frame",
        "info_backpressure_mid_frame",
        "egress_mid_window"
    };
    hit({"stall_", names[kind-1]});
  endfunction

  protected function void count_commit(int kind);
    string names[10] = '{
        "old_bank_still_decoding",
        "refused_rule_1",
        "refused_rule_2",
        "refused_rule_3",
        "refused_rule_4",
        "write_active_bank",
        "write_locked_inactive_bank",
        "refused_rule_5",
        "refused_rule_6",
        "refused_rule_7"
    };
    hit({"commit_", names[kind-1]});
  endfunction

  protected function void count_reset(int kind);
    string names[6] = '{
        "frames_in_flight_both_directions",
        "first_cycle_apb",
        "first_cycle_dec_desc",
        "first_cycle_llr",
        "first_cycle_enc_desc",
        "first_cycle_enc_in"
    };
    hit({"reset_", names[kind-1]});
  endfunction

  // Port state
  protected bit in_reset;
  protected frame_t dec_unpaired[$];
  protected frame_t dec_in_flight[$];
  protected packet_t packets[$];
  protected bit llr_in_packet;
  protected packet_t llr_packet;
  protected bit info_in_packet;
  protected int enc_in_flight;
  protected longint unsigned dec_started;
  protected longint unsigned dec_finished;
  protected int egress_held;
  protected bit previous_valid;
  protected bit previous_irregular;
  protected bit previous_gated;
  protected int previous_memory;
  protected longint unsigned previous_last;

  // Soft output: SHIFT of each decoder frame in order (-1 for an error frame), beats taken on
  // each output since reset, and the beats of the output that is ahead, for pairing
  protected int soft_shifts[$];
  protected longint unsigned hard_taken;
  protected longint unsigned soft_taken;
  protected longint unsigned soft_finished;
  protected logic [BEAT_W-1:0] hard_beats[$];
  protected logic [SOFT_BEAT_W-1:0] soft_beats[$];
  protected int credit_held;

  // Commit outcome: requested, then pending seen clear, then decided on the next STATUS read
  protected int commit_state;
  protected int commit_old_bank;
  protected longint unsigned commit_cycle;

  function new(virtual tb_fec_if bus, tb_shared shared, tb_scoreboard board);
    this.bus = bus;
    this.shared = shared;
    this.board = board;
    add_points();
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      step();
    end
  endtask

  protected function void step();
    if (bus.rst_n !== 1'b1) begin
      if (!in_reset) reset_start();
      in_reset = 1'b1;
      return;
    end
    if (in_reset) first_cycle();
    in_reset = 1'b0;

    stalls();
    apb();
    if (bus.dec_desc_tvalid === 1'b1 && bus.dec_desc_tready === 1'b1) dec_descriptor();
    if (bus.llr_tvalid === 1'b1 && bus.llr_tready === 1'b1) llr_slot();
    if (bus.dec_out_tvalid === 1'b1 && bus.dec_out_tready === 1'b1 && bus.dec_out_tlast === 1'b1)
    begin
      dec_finished++;
      if (dec_in_flight.size() > 0) gating(dec_in_flight.pop_front(), bus.dec_out_tuser);
    end
    if (shared.has_soft) soft_output();
    if (bus.enc_desc_tvalid === 1'b1 && bus.enc_desc_tready === 1'b1) enc_descriptor();
    if (bus.enc_in_tvalid === 1'b1 && bus.enc_in_tready === 1'b1)
      info_in_packet = bus.enc_in_tlast !== 1'b1;
    if (bus.enc_out_tvalid === 1'b1 && bus.enc_out_tready === 1'b1 && bus.enc_out_tlast === 1'b1)
      enc_in_flight--;
    pair_frames();
  endfunction

  // Reset

  protected function void reset_start();
    if ((dec_in_flight.size() > 0 || llr_in_packet) && (enc_in_flight > 0 || info_in_packet))
      count_reset(RESET_BOTH_IN_FLIGHT);
    dec_unpaired.delete();
    dec_in_flight.delete();
    packets.delete();
    llr_in_packet = 1'b0;
    info_in_packet = 1'b0;
    enc_in_flight = 0;
    dec_started = 0;
    dec_finished = 0;
    previous_valid = 1'b0;
    commit_state = 0;
    soft_shifts.delete();
    hard_beats.delete();
    soft_beats.delete();
    hard_taken = 0;
    soft_taken = 0;
    soft_finished = 0;
    credit_held = 0;
  endfunction

  protected function void first_cycle();
    // An offer counts, because enc_in_tready stays low until an encoder descriptor is accepted
    if (bus.psel === 1'b1) count_reset(FIRST_APB);
    if (bus.dec_desc_tvalid === 1'b1) count_reset(FIRST_DEC_DESC);
    if (bus.llr_tvalid === 1'b1) count_reset(FIRST_LLR);
    if (bus.enc_desc_tvalid === 1'b1) count_reset(FIRST_ENC_DESC);
    if (bus.enc_in_tvalid === 1'b1) count_reset(FIRST_ENC_IN);
  endfunction

  // Stalls inside a packet, and the egress holding the chain while a frame is in the stages

  protected function void stalls();
    if (llr_in_packet && bus.llr_tvalid !== 1'b1) count_stall(STALL_LLR_GAP);
    if (llr_in_packet && bus.llr_tvalid === 1'b1 && bus.llr_tready !== 1'b1)
      count_stall(STALL_LLR_BACKPRESSURE);
    if (info_in_packet && bus.enc_in_tvalid !== 1'b1) count_stall(STALL_INFO_GAP);
    if (info_in_packet && bus.enc_in_tvalid === 1'b1 && bus.enc_in_tready !== 1'b1)
      count_stall(STALL_INFO_BACKPRESSURE);
    // LLR gaps are shorter than this, so only the egress holds the decoder for so long
    if (bus.dec_out_tvalid === 1'b1 && bus.dec_out_tready !== 1'b1 && bus.advance !== 1'b1 &&
        dec_started >= dec_finished + 2)
      egress_held++;
    else egress_held = 0;
    if (egress_held == EGRESS_HOLD) count_stall(STALL_EGRESS_MID_WINDOW);
  endfunction

  // Descriptors

  // Error kind of a descriptor under the specification's rules, 0 when it is valid
  protected function int descriptor_error(descriptor_t descriptor, output frame_t frame);
    int bank = shared.active_bank;
    int profile = int'(descriptor.profile);
    int length = int'(descriptor.length);
    int shorten = int'(descriptor.shorten);
    int data_slots;
    int capacity;
    int bits;
    frame.valid = 1'b0;
    frame.accepted = bus.cycle;
    frame.corrected = 0;
    frame.length = length;
    frame.gated = 1'b0;
    frame.stages = 0;
    frame.settled = -1;
    frame.columns = tb_profile_columns(bank, profile);
    frame.memory = tb_profile_memory(bank, profile);
    frame.irregular = tb_profile_absent(bank, profile) > 0;
    if (tb_profile_enabled(bank, profile) == 0) return ERROR_DISABLED;
    if (length < MIN_FRAME) return ERROR_SHORT;
    if (length > MAX_FRAME) return ERROR_LONG;
    data_slots = length > frame.memory ? length - frame.memory : 0;
    capacity   = data_slots * tb_profile_info_bits(bank, profile);
    if (shorten > capacity) return ERROR_SHORTEN;
    frame.valid = 1'b1;

    bits = capacity - shorten;
    columns = frame.columns;
    length_min = length == MIN_FRAME;
    length_tail = length <= frame.memory;
    length_tail_next = length == frame.memory + 1;
    length_max = length == MAX_FRAME;
    irregular = frame.irregular;
    shortened = shorten > 0;
    bits_class = bits == 0 ? 0 : bits <= BEAT_W ? 1 : 2;
    // The first shortened bit (index B) in data slot 0, or shortened bits in two slots or more
    if (shorten == 0 || data_slots == 0) shorten_class = 0;
    else if (bits < tb_profile_info_bits(bank, profile)) shorten_class = 1;
    else if (bits / tb_profile_info_bits(bank, profile) < data_slots - 1) shorten_class = 2;
    else shorten_class = 3;
    return 0;
  endfunction

  protected function void dec_descriptor();
    descriptor_t descriptor = bus.dec_desc_tdata;
    frame_t frame;
    int kind = descriptor_error(descriptor, frame);
    if (kind != 0) begin
      count_error(DECODER, kind);
    end else begin
      direction = DECODER;
      count_frame();
      foreach (board.dec_expected[n]) begin
        tb_dec_job job = board.dec_expected[n];
        if (job.descriptor != descriptor) continue;
        if (job.early()) count_error(DECODER, ERROR_EARLY);
        if (job.missing()) count_error(DECODER, ERROR_MISSING);
        frame.corrected = job.corrected_ones + job.corrected_zeros;
        frame.gated = job.gated;
        frame.stages = job.stages;
        frame.settled = job.settled;
        break;
      end
    end
    dec_unpaired.push_back(frame);
    dec_in_flight.push_back(frame);
    if (shared.has_soft)
      soft_shifts.push_back(kind == 0 ? tb_profile_shift(
                            shared.active_bank, int'(descriptor.profile)) : -1);
  endfunction

  protected function void enc_descriptor();
    descriptor_t descriptor = bus.enc_desc_tdata;
    frame_t frame;
    int kind = descriptor_error(descriptor, frame);
    if (kind != 0) begin
      count_error(ENCODER, kind);
      return;
    end
    direction = ENCODER;
    count_frame();
    enc_in_flight++;
    foreach (board.enc_expected[n]) begin
      tb_enc_job job = board.enc_expected[n];
      if (job.descriptor != descriptor) continue;
      if (job.early()) count_error(ENCODER, ERROR_EARLY);
      if (job.missing()) count_error(ENCODER, ERROR_MISSING);
      break;
    end
  endfunction

  // Stage gating of a frame that has left on dec_out. The stage that settles it comes from the
  // model. Stages STAGES to 11 skipped it, counted when its status agrees with the model. By the
  // rule, a frame settled in stage s gets its mark exactly when it starts in stage s + k if
  // N - 1 + V = k * L, so one advance off is the advance before or after.
  protected function void gating(frame_t frame, logic [DEC_USER_W-1:0] user);
    int stages = int'(user[USER_STAGES+:4]);
    int spacing;
    int reach;
    int stage;
    if (!frame.valid) return;
    if (frame.settled >= 0 && frame.settled < DECODER_STAGES - 1)
      hit($sformatf("gate_settled_in_stage_%0d", frame.settled));
    if (stages == frame.stages && stages > 0 && stages < DECODER_STAGES) begin
      hit($sformatf("gate_skipped_stages_%0d", DECODER_STAGES - stages));
      for (stage = stages; stage < DECODER_STAGES; stage++)
      hit($sformatf("gate_skipped_by_stage_%0d", stage));
    end
    if (!frame.gated || frame.settled < 0) return;
    spacing = tb_stage_spacing();
    reach   = frame.length - 1 + tb_mark_delay();
    if ((reach + 1) % spacing == 0 && frame.settled + (reach + 1) / spacing < DECODER_STAGES)
      hit("gate_rule_mark_before_start");
    if ((reach - 1) % spacing == 0 && frame.settled + (reach - 1) / spacing < DECODER_STAGES)
      hit("gate_rule_mark_after_start");
  endfunction

  // LLR packets, delimited by tlast, belong to the descriptors in order

  protected function void llr_slot();
    logic [LLR_W-1:0] value;
    if (!llr_in_packet) begin
      llr_packet.first = bus.cycle;
      llr_packet.full_magnitude = 1'b1;
      llr_in_packet = 1'b1;
      dec_started++;
    end
    for (int s = 0; s < SLOT_SYMBOLS; s++) begin
      value = bus.llr_tdata[LLR_W*s+:LLR_W];
      if (value != LLR_W'(LLR_MAX) && value != LLR_W'(-LLR_MAX) && value != LLR_W'(-LLR_MAX - 1))
        llr_packet.full_magnitude = 1'b0;
    end
    if (bus.llr_tlast === 1'b1) begin
      llr_packet.last = bus.cycle;
      packets.push_back(llr_packet);
      llr_in_packet = 1'b0;
    end
  endfunction

  protected function void pair_frames();
    frame_t  frame;
    packet_t packet;
    while (dec_unpaired.size() > 0 && packets.size() > 0) begin
      frame  = dec_unpaired.pop_front();
      packet = packets.pop_front();
      if (frame.valid && previous_valid && packet.first == previous_last + 1) begin
        hit($sformatf("back_to_back_k%0d_k%0d", previous_columns, frame.columns));
        if (frame.memory != previous_memory) hit("back_to_back_memory_change");
        if (frame.memory != previous_memory && frame.irregular != previous_irregular)
          hit("back_to_back_irregular_regular_memory_change");
      end
      // Neighbours inside one stage: the frame starts within one stage spacing of the last slot
      // of the frame before it
      if (frame.valid && previous_valid && previous_gated != frame.gated &&
          packet.first <= previous_last + longint'(tb_stage_spacing()))
        hit(frame.gated ? "gate_gated_after_ungated" : "gate_ungated_after_gated");
      // Every LLR at magnitude 15 and at least three wrong channel decisions corrected. The symbols
      // of one check of a regular profile include all three parity columns, which are never forced,
      // so a wrong check gives at least three corrections while a single wrong symbol gives one.
      if (frame.valid && packet.full_magnitude && frame.corrected >= longint'(ROWS)) begin
        hit("wrong_check_full_magnitude");
      end
      previous_valid = frame.valid;
      previous_gated = frame.gated;
      previous_irregular = frame.irregular;
      previous_columns = frame.columns;
      previous_memory = frame.memory;
      previous_last = packet.last;
    end
  endfunction

  // Soft output

  protected function void soft_output();
    bit hard_transfer = bus.dec_out_tvalid === 1'b1 && bus.dec_out_tready === 1'b1;
    bit soft_transfer = bus.soft_out_tvalid === 1'b1 && bus.soft_out_tready === 1'b1;
    bit hard_held;
    bit soft_held;
    int shift;

    if (hard_transfer) begin
      hard_taken++;
      hard_beats.push_back(bus.dec_out_tdata);
    end
    if (soft_transfer) begin
      soft_taken++;
      soft_beats.push_back(bus.soft_out_tdata);
      soft_values(bus.soft_out_tdata);
      if (bus.soft_out_tlast === 1'b1) begin
        soft_finished++;
        shift = soft_shifts.size() > 0 ? soft_shifts.pop_front() : -1;
        if (shift >= 0 && shift < SOFT_SHIFTS) hit($sformatf("soft_shift_%0d", shift));
      end
    end
    if (hard_transfer && soft_transfer && bus.dec_out_tlast === 1'b1 && bus.soft_out_tlast === 1'b1)
      hit("soft_tlast_with_dec_tlast");
    if ((hard_transfer || soft_transfer) &&
        (hard_taken == soft_taken + 8 || soft_taken == hard_taken + 8))
      hit("soft_streams_8_beats_apart");
    while (hard_beats.size() > 0 && soft_beats.size() > 0) begin
      pair_beats(hard_beats.pop_front(), soft_beats.pop_front());
    end

    // One output held with the other drained, a frame in flight, and the decoder not advancing
    // although an LLR slot is offered, for 32 cycles in a row
    hard_held = bus.dec_out_tvalid === 1'b1 && bus.dec_out_tready !== 1'b1;
    soft_held = bus.soft_out_tvalid === 1'b1 && bus.soft_out_tready !== 1'b1;
    if (((hard_held && bus.soft_out_tvalid !== 1'b1 && dec_started > dec_finished) ||
         (soft_held && bus.dec_out_tvalid !== 1'b1 && dec_started > soft_finished)) &&
        bus.advance !== 1'b1 && bus.llr_tvalid === 1'b1)
      credit_held++;
    else credit_held = 0;
    if (credit_held == EGRESS_HOLD) hit("soft_held_until_credit_stop");
  endfunction

  protected function void soft_values(logic [SOFT_BEAT_W-1:0] data);
    logic [SOFT_NIBBLE_W-1:0] q;
    bit plus = 1'b0;
    bit minus = 1'b0;
    for (int b = 0; b < BEAT_W; b++) begin
      q = data[SOFT_NIBBLE_W*b+:SOFT_NIBBLE_W];
      plus = plus || q == 4'h7;
      minus = minus || q == 4'h9;
    end
    if (plus) hit("soft_q_plus_7");
    if (minus) hit("soft_q_minus_7");
  endfunction

  // A decision of 1 whose posterior lies in -2^SHIFT < P < 0
  protected function void pair_beats(logic [BEAT_W-1:0] hard, logic [SOFT_BEAT_W-1:0] values);
    for (int b = 0; b < BEAT_W; b++) begin
      if (hard[b] === 1'b1 && values[SOFT_NIBBLE_W*b+:SOFT_NIBBLE_W] == '0) begin
        hit("soft_q_zero_on_hard_one");
        return;
      end
    end
  endfunction

  // Registers

  protected function void apb();
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] status;
    int bank;
    if (bus.psel !== 1'b1 || bus.penable !== 1'b1 || bus.pready !== 1'b1) return;
    address = bus.paddr;

    // Table writes refused because the bank is locked
    if (bus.pwrite === 1'b1 && address >= ADDR_TABLE && bus.pslverr === 1'b1) begin
      bank = int'(address[10]);
      count_commit(bank == shared.active_bank ? LOCKED_ACTIVE_WRITE : LOCKED_INACTIVE_WRITE);
    end

    if (bus.pwrite === 1'b1 && address == ADDR_CTRL && bus.pstrb[0] === 1'b1 &&
        bus.pwdata[CTRL_COMMIT] === 1'b1 && commit_state == 0) begin
      commit_state = 1;
      commit_old_bank = shared.active_bank;
      commit_cycle = bus.cycle;
    end

    if (bus.pwrite === 1'b0 && address == ADDR_STATUS && bus.prdata[STATUS_ECC_FATAL] === 1'b1)
      hit("ecc_fatal");

    if (bus.pwrite !== 1'b0 || address != ADDR_STATUS || commit_state == 0) return;
    status = bus.prdata;
    if (commit_state == 1) begin
      if (status[STATUS_COMMIT_PENDING] === 1'b0) commit_state = 2;
      return;
    end

    // ACTIVE_BANK follows one cycle after the commit, so the read after pending cleared decides
    commit_state = 0;
    if (status[STATUS_COMMIT_ERROR] === 1'b1) begin
      case (int'(status[STATUS_ERROR_RULE+:3]))
        1: count_commit(COMMIT_REFUSED_RULE_1);
        2: count_commit(COMMIT_REFUSED_RULE_2);
        3: count_commit(COMMIT_REFUSED_RULE_3);
        4: count_commit(COMMIT_REFUSED_RULE_4);
        5: count_commit(COMMIT_REFUSED_RULE_5);
        6: count_commit(COMMIT_REFUSED_RULE_6);
        7: count_commit(COMMIT_REFUSED_RULE_7);
        default: ;
      endcase
    end else if (int'(status[STATUS_ACTIVE_BANK]) != commit_old_bank) begin
      foreach (dec_in_flight[n]) begin
        if (dec_in_flight[n].valid && dec_in_flight[n].accepted < commit_cycle) begin
          count_commit(COMMIT_OLD_BANK_DECODING);
          break;
        end
      end
    end
  endfunction
endclass
