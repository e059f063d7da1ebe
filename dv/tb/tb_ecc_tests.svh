// Window memory ECC: single and double flips injected under traffic, and the fatal control word
class tb_ecc_tests extends tb_tests;

  // State of the decoder when an injection is armed
  typedef enum int {
    ARM_BUSY,
    ARM_INPUT_STALL,
    ARM_OUTPUT_STALL,
    ARM_IDLE
  } arm_e;

  typedef struct {
    int stage;
    int memory;
    int bank;
    int bit0;
    int bit1;
    bit double_flip;
  } place_t;

  localparam longint unsigned APPLY_LIMIT = 100_000;
  localparam longint unsigned LEAVE_LIMIT = 400_000;
  localparam int unsigned STILL_CYCLES = 32;

  // Frames of one injection: the frame that must own the word when known, and the frames sent
  // after an arm with the decoder idle. They are members rather than task arguments or task
  // locals, because the full-size model freed a frame that a finished task's frame had held.
  protected tb_dec_job owner;
  protected tb_dec_job idle_jobs[$];

  // Last slot and description of the owner in a last-slot case, members for the same reason
  protected int last_slot;
  protected string last_frame;

  protected bit traffic_paused;
  protected bit traffic_stop;
  protected bit stalls_held;
  protected int injections;
  protected int stalled_arms;
  protected int flagged_frames;

  function new(virtual tb_fec_if bus);
    super.new(bus);
  endfunction

  virtual task run_more(string test, output bit known);
    known = 1'b1;
    case (test)
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      default: known = 1'b0;
    endcase
  endtask

  // Codewords

  // Data, Hamming check bits and the overall parity bit
  function int stored_bits(int data_bits);
    int checks = 1;
    while ((1 << checks) < data_bits + checks + 1) checks++;
    return data_bits + checks + 1;
  endfunction

  function int data_bits(int memory, int bank);
    case (memory)
      MEMORY_WINDOW: return PART_LANES[(bank/4)%ECC_GROUP_PARTS] * POSTERIOR_BITS;
      MEMORY_RECORD: return RECORD_DATA_BITS;
      default: return CONTROL_DATA_BITS;
    endcase
  endfunction

  function int flips(place_t place);
    int width = stored_bits(data_bits(place.memory, place.bank));
    int count = place.bit0 < width ? 1 : 0;
    if (place.double_flip && place.bit1 < width && place.bit1 != place.bit0) count++;
    return count;
  endfunction

  // The record data of the last stage has no reader
  function bit silent(place_t place);
    return place.memory == MEMORY_RECORD && place.stage == ECC_STAGES - 1;
  endfunction

  function logic [APB_DATA_W-1:0] place_value(place_t place, bit arm);
    return inject_value(place.memory, place.stage, place.bank, place.bit0, place.bit1,
                        place.double_flip, arm);
  endfunction

  function string place_text(place_t place);
    string memories[3] = '{"window", "record", "control"};
    string text;
    text = $sformatf("stage %0d %s", place.stage, memories[place.memory]);
    if (place.memory == MEMORY_WINDOW)
      text = {text, $sformatf(" (%0d data bits)", data_bits(place.memory, place.bank))};
    text = {text, $sformatf(" bank %0d bit %0d", place.bank, place.bit0)};
    if (place.double_flip) text = {text, $sformatf(" and %0d", place.bit1)};
    return text;
  endfunction

  // Data bits of the window words of the build, smallest first
  function void window_widths(ref int widths[$]);
    int bits;
    widths.delete();
    for (int part = 0; part < ECC_GROUP_PARTS; part++) begin
      bits = PART_LANES[part] * POSTERIOR_BITS;
      if (!(bits inside {widths})) widths.push_back(bits);
    end
    widths.sort();
  endfunction

  // A window bank of a part with the given data bits, any residue
  function int window_bank(int bits);
    int parts[$];
    for (int part = 0; part < ECC_PARTS; part++) begin
      if (PART_LANES[part%ECC_GROUP_PARTS] * POSTERIOR_BITS == bits) parts.push_back(part);
    end
    return 4 * parts[random.below(parts.size())] + random.below(4);
  endfunction

  // A stored bit: data, a check bit or the overall parity bit
  function int stored_bit(int width, int data);
    int draw = random.below(10);
    if (draw < 2) return width - 1;
    if (draw < 4) return random.between(data, width - 2);
    return random.below(data);
  endfunction

  // A place of the memory; bits is the window word's data bits. A double flip takes two
  // different stored bits.
  function place_t make_place(int stage, int memory, int bits, bit double_flip);
    place_t place;
    int width;
    place.stage = stage;
    place.memory = memory;
    place.bank = memory == MEMORY_WINDOW ? window_bank(bits) : random.below(ecc_banks(memory));
    place.double_flip = double_flip;
    width = stored_bits(data_bits(memory, place.bank));
    place.bit0 = stored_bit(width, data_bits(memory, place.bank));
    place.bit1 = random.below(64);
    if (double_flip) begin
      place.bit1 = random.below(width - 1);
      if (place.bit1 >= place.bit0) place.bit1++;
    end
    return place;
  endfunction

  // Window parts whose lanes lie in a column of K columns
  function void column_parts(int columns, int column, ref int parts[$]);
    int lanes = SLOT_SYMBOLS / ECC_GROUPS;
    int symbol;
    parts.delete();
    for (int part = 0; part < ECC_PARTS; part++) begin
      symbol = (part / ECC_GROUP_PARTS) * lanes + PART_FIRST_LANE[part%ECC_GROUP_PARTS];
      if (symbol / (SLOT_SYMBOLS / columns) == column) parts.push_back(part);
    end
  endfunction

  // Traffic

  // Decoder frames of random profiles and sizes up to about 40 data slots, and some encoder frames,
  // with no error case, because an error frame never carries an ECC bit
  protected task traffic();
    tb_dec_job dec_job;
    tb_enc_job enc_job;
    int draw;
    while (!traffic_stop) begin
      if (traffic_paused || env.llr.waiting() >= 2) begin
        env.cycles(4);
        continue;
      end
      draw = random.below(100);
      dec_job = env.random_dec(draw < 10 ? SIZE_TAIL_ONLY : draw < 30 ? SIZE_ONE_BEAT : SIZE_BEATS);
      if (dec_job != null) env.submit_dec(dec_job);
      if (random.chance(25) && env.info.waiting() < 2) begin
        enc_job = env.random_enc(env.random_size());
        if (enc_job != null) env.submit_enc(enc_job);
      end
      env.cycles(random.below(100));
    end
  endtask

  protected task stall_changes();
    while (!traffic_stop) begin
      for (int n = random.between(1000, 3000); n > 0 && !traffic_stop; n--) env.cycles(1);
      if (!stalls_held) random_stalls(30, 8);
    end
  endtask

  // No decoder frame left anywhere, and none made until traffic resumes
  protected task quiet_decoder();
    longint unsigned start = bus.cycle;
    traffic_paused = 1'b1;
    while (!env.llr.idle() || !env.dec_desc.idle() || env.board.dec_expected.size() > 0 ||
           env.board.soft_expected.size() > 0) begin
      env.cycles(1);
      if (bus.cycle - start > LEAVE_LIMIT) begin
        env.shared.error($sformatf("decoder frames still in flight; %s", env.progress()));
        return;
      end
    end
  endtask

  // The decoder has not advanced for STILL_CYCLES cycles in a row; still is 0 at the limit
  protected task wait_still(longint unsigned limit, output bit still);
    longint unsigned start = bus.cycle;
    longint unsigned low;
    int unsigned quiet = 0;
    while (quiet < STILL_CYCLES && bus.cycle - start < limit) begin
      low = bus.advance_low;
      env.cycles(1);
      if (bus.advance_low != low) quiet++;
      else quiet = 0;
    end
    still = quiet >= STILL_CYCLES;
  endtask

  // Injections

  // Frames in flight and every frame made from now on until ARM clears are the candidates
  protected task arm(place_t place);
    logic [DEC_USER_W-1:0] allowed = '0;
    int count = flips(place);
    if (count == 1 && !silent(place)) allowed[USER_ECC_CORRECTED] = 1'b1;
    if (count == 2 && !silent(place)) allowed[USER_ECC_UNCORRECTABLE] = 1'b1;
    env.board.ecc_open_candidates(allowed, count == 2);
    env.write_register(ADDR_ECC_INJECT, place_value(place, 1'b1));
  endtask

  // Writes happen only in advances, so ARM stays set while the decoder stands still, and with no
  // frame in the decoder whatever it does
  protected task check_still_armed(place_t place, bit idle = 1'b0);
    logic [APB_DATA_W-1:0] data;
    longint unsigned start = bus.cycle;
    longint unsigned low = bus.advance_low;
    env.cycles(64);
    env.read_register(ADDR_ECC_INJECT, data);
    if (!idle && bus.advance_low - low != bus.cycle - start) return;
    if (!idle) stalled_arms++;
    if (data !== place_value(place, 1'b1))
      env.shared.error($sformatf(
                       "ECC_INJECT 0x%08h after %0d cycles without an advance, armed with 0x%08h",
                       data,
                       bus.cycle - start,
                       place_value(
                           place, 1'b1
                       )
                       ));
  endtask

  // ARM clears once the injection is applied, and the fields read as written
  protected task wait_applied(place_t place);
    logic [APB_DATA_W-1:0] data;
    longint unsigned start = bus.cycle;
    forever begin
      env.read_register(ADDR_ECC_INJECT, data);
      if (data[INJECT_ARM] !== 1'b1) break;
      if (bus.cycle - start > APPLY_LIMIT) begin
        env.shared.error(
            $sformatf(
            "injection into %s still armed after %0d cycles", place_text(place), APPLY_LIMIT));
        break;
      end
      env.cycles(8);
    end
    if ((data & INJECT_FIELDS) !== place_value(place, 1'b0))
      env.shared.error(
          $sformatf("ECC_INJECT 0x%08h once applied, written 0x%08h", data, place_value(place, 1'b1)
          ));
    env.board.ecc_close_candidates();
  endtask

  // Candidates that carry the bit the injection allows, by tag; each must be the owner when known
  protected function int count_flagged(place_t place, output string tags);
    int flagged = 0;
    tags = "";
    foreach (env.board.ecc_candidates[n]) begin
      if ((env.board.ecc_candidates[n].ecc_seen & env.board.ecc_candidates[n].ecc_allowed) == '0)
        continue;
      flagged++;
      tags = {tags, $sformatf(" %0d", env.board.ecc_candidates[n].tag)};
      if (owner != null && env.board.ecc_candidates[n] != owner)
        env.shared.error($sformatf(
                         "injection into %s: %s carries the ECC bit, expected %s",
                         place_text(
                             place
                         ),
                         env.board.ecc_candidates[n].describe(),
                         owner.describe()
                         ));
    end
    return flagged;
  endfunction

  // Once the candidates have left: one of them carries the event's status bit, and the counters,
  // the capture and the interrupt sources show exactly that event
  protected task check_injection(place_t place, arm_e mode);
    string modes[4] = '{"busy", "stalled at the input", "stalled at the outputs", "idle"};
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] capture;
    logic [APB_DATA_W-1:0] sources;
    longint unsigned start = bus.cycle;
    int count = flips(place);
    bit corrected = count == 1 && !silent(place);
    bit uncorrectable = count == 2 && !silent(place);
    int flagged;
    string tags;
    while (!env.board.ecc_candidates_done() && bus.cycle - start < LEAVE_LIMIT) env.cycles(1);
    if (!env.board.ecc_candidates_done())
      env.shared.error($sformatf(
                       "frames in flight at the injection have not left; %s", env.progress()));
    env.cycles(16);

    flagged = count_flagged(place, tags);
    owner   = null;
    if (flagged != int'(corrected || uncorrectable))
      env.shared.error($sformatf(
                       "injection into %s: %0d of %0d candidate frames carry ECC_%s, expected %0d",
                       place_text(
                           place
                       ),
                       flagged,
                       env.board.ecc_candidates.size(),
                       count == 2 ? "UNCORRECTABLE" : "CORRECTED",
                       int'(corrected || uncorrectable)
                       ));
    injections++;
    flagged_frames += flagged;
    $display("cycle %0d: injection %0d into %s, armed %s: %0d candidates, flagged tags:%s",
             bus.cycle, injections, place_text(place), modes[int'(mode)],
             env.board.ecc_candidates.size(), flagged > 0 ? tags : " none");

    // Counters and capture
    env.board.ecc_corrected += longint'(corrected);
    env.board.ecc_uncorrect += longint'(uncorrectable);
    if (uncorrectable && !env.board.ecc_capture[CAPTURE_VALID]) begin
      env.read_register(ADDR_ECC_CAPTURE, capture);
      check_capture(capture, place);
      env.board.ecc_capture = capture;
    end
    env.check_ecc_registers();

    // ECC sources: only this event's, and irq as IRQ_ENABLE says
    env.read_register(ADDR_IRQ_STATUS, status);
    sources = '0;
    sources[IRQ_ECC_CORRECTED] = corrected;
    sources[IRQ_ECC_UNCORRECTABLE] = uncorrectable;
    if ((status & (32'h7 << IRQ_ECC_CORRECTED)) !== sources)
      env.shared.error($sformatf(
                       "injection into %s: IRQ_STATUS 0x%03h, ECC sources expected 0x%03h",
                       place_text(
                           place
                       ),
                       status,
                       sources
                       ));
    if (bus.irq !== |(status & env.irq_enable))
      env.shared.error(
          $sformatf(
          "irq is %b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", bus.irq, status, env.irq_enable
          ));
    if (sources != '0) env.write_register(ADDR_IRQ_STATUS, sources);
  endtask

  protected function void check_capture(logic [APB_DATA_W-1:0] capture, place_t place);
    int limit = place.memory == MEMORY_WINDOW ? WINDOW / 4 : WINDOW;
    if (capture[CAPTURE_VALID] !== 1'b1 || int'(capture[CAPTURE_MEMORY+:2]) != place.memory ||
        int'(capture[CAPTURE_STAGE+:4]) != place.stage ||
        int'(capture[CAPTURE_BANK+:8]) != place.bank || int'(capture[CAPTURE_ADDRESS+:7]) >= limit)
      env.shared.error($sformatf(
                       "ECC_CAPTURE 0x%08h after an uncorrectable word in %s, ADDRESS below %0d",
                       capture,
                       place_text(
                           place
                       ),
                       limit
                       ));
  endfunction

  // Holds back a later LLR slot of the frame being sent; 0 when no frame has two slots left
  protected function bit hold_inside_frame();
    tb_dec_job job = env.llr.sending();
    if (job == null || job.slots - env.llr.slots_started(job) < 2) return 1'b0;
    env.llr.hold(job, random.between(env.llr.slots_started(job) + 1, job.slots - 1));
    return 1'b1;
  endfunction

  // One injection in the given state of the decoder; ARM_IDLE lets traffic resume after the arm
  protected task inject(place_t place, arm_e mode);
    bit still;
    longint unsigned start = bus.cycle;

    // IRQ bit 9 enabled for about half the injections
    env.irq_enable = env.irq_enable_reset();
    env.irq_enable[IRQ_ECC_CORRECTED] = random.chance(50);
    env.write_register(ADDR_IRQ_ENABLE, env.irq_enable);

    case (mode)
      ARM_INPUT_STALL: begin
        while (!hold_inside_frame()) begin
          if (bus.cycle - start > APPLY_LIMIT) begin
            env.shared.error("no frame to hold at the input");
            return;
          end
          env.cycles(1);
        end
        while (!env.llr.holding() && bus.cycle - start < APPLY_LIMIT) env.cycles(1);
        wait_still(20_000, still);
        arm(place);
        check_still_armed(place);
        env.llr.release_hold();
      end
      ARM_OUTPUT_STALL: begin
        env.dec_out.stall.paused  = 1'b1;
        env.soft_out.stall.paused = 1'b1;
        wait_still(20_000, still);
        arm(place);
        check_still_armed(place);
        env.dec_out.stall.paused  = 1'b0;
        env.soft_out.stall.paused = 1'b0;
      end
      ARM_IDLE: begin
        quiet_decoder();
        arm(place);
        check_still_armed(place, 1'b1);
        traffic_paused = 1'b0;
      end
      default: begin
        while (env.board.dec_expected.size() == 0 && bus.cycle - start < APPLY_LIMIT) env.cycles(1);
        arm(place);
      end
    endcase
    wait_applied(place);
    check_injection(place, mode);
  endtask

  // With the decoder idle, the injection waits for the frames of idle_jobs, sent after it, the
  // first of which owns the word
  protected task inject_idle(place_t place);
    quiet_decoder();
    arm(place);
    check_still_armed(place, 1'b1);
    owner = idle_jobs[0];
    foreach (idle_jobs[n]) env.submit_dec(idle_jobs[n]);
    idle_jobs.delete();
    wait_applied(place);
    check_injection(place, ARM_IDLE);
  endtask

  // Tests

  // Single flips under random traffic, armed with the decoder busy, stalled at its input or
  // outputs, or idle. The layout build takes every stage with each memory, stored bits that do not
  // exist, the last slot of a frame and an injection across a commit. The full-size model is
  // several times slower, so the full build takes only what the layout build lacks: each window
  // word width, its record and control words, and words that only the exit reads. Both take words
  // first read by an absent entry.
  task test_ecc_single();
    int entries[PROFILES];
    place_t places[$];
    if (!has_ecc) begin
      ecc_absent();
      return;
    end
    if (env.irregular.size() == 0) env.shared.error("no irregular profile image for this build");
    env.choose_mixed_entries(PROFILES - 1, entries);
    env.load_bank(entries);
    env.commit();
    random_stalls(30, 8);
    traffic_stop   = 1'b0;
    traffic_paused = 1'b0;
    fork
      traffic();
      stall_changes();
      begin
        start_clean();
`ifdef HV_LAYOUT
        stage_places(places);
        sweep(places, frames);
        bit_cases();
        last_slot_cases();
        commit_case();
`else
        width_places(places);
        sweep(places, frames);
`endif
        absent_tap_cases();
        exit_only_cases();
        traffic_stop = 1'b1;
      end
    join
    traffic_paused = 1'b0;
    env.drain();
    $display("ECC: %0d injections, %0d frames flagged, %0d armed while the decoder stood still",
             injections, flagged_frames, stalled_arms);
  endtask

  // Memories start from unknown values and are not cleared by reset, so the first exits of each
  // stage read words not written since reset; none of them may count
  protected task start_clean();
    int frames_before = env.board.dec_frames;
    logic [APB_DATA_W-1:0] status;
    while (env.board.dec_frames < frames_before + 6) env.cycles(16);
    env.check_ecc_registers();
    env.read_register(ADDR_IRQ_STATUS, status);
    if ((status & (32'h7 << IRQ_ECC_CORRECTED)) != '0)
      env.shared.error($sformatf("IRQ_STATUS 0x%03h after reset with no injection", status));
    $display("cycle %0d: %0d frames decoded after reset with no ECC event", bus.cycle,
             env.board.dec_frames);
  endtask

  // Every stage with each memory, the window word widths taking turns over the stages
  protected function void stage_places(ref place_t places[$]);
    int kinds[$];
    window_widths(kinds);
    for (int stage = 0; stage < ECC_STAGES; stage++) begin
      places.push_back(make_place(stage, MEMORY_WINDOW, kinds[stage%kinds.size()], 1'b0));
      places.push_back(make_place(stage, MEMORY_RECORD, 0, 1'b0));
      places.push_back(make_place(stage, MEMORY_CONTROL, 0, 1'b0));
    end
  endfunction

  // A window word of each width, a record word that has a reader and a control word, each in a
  // random stage
  protected function void width_places(ref place_t places[$]);
    int kinds[$];
    window_widths(kinds);
    foreach (kinds[n]) begin
      places.push_back(make_place(random.below(ECC_STAGES), MEMORY_WINDOW, kinds[n], 1'b0));
    end
    places.push_back(make_place(random.below(ECC_STAGES - 1), MEMORY_RECORD, 0, 1'b0));
    places.push_back(make_place(random.below(ECC_STAGES), MEMORY_CONTROL, 0, 1'b0));
  endfunction

  // Single flips into the places in random order and arming state; count 0 takes them all
  protected task sweep(place_t places[$], int count);
    arm_e mode;
    int   pick;
    int   draw;
    if (count <= 0 || count > places.size()) count = places.size();
    for (int n = 0; n < count; n++) begin
      pick = random.below(places.size());
      draw = random.below(100);
      mode = draw < 50 ? ARM_BUSY : draw < 70 ? ARM_INPUT_STALL : draw < 85 ? ARM_OUTPUT_STALL :
          ARM_IDLE;
      inject(places[pick], mode);
      places.delete(pick);
    end
  endtask

  // A bit at or above the stored width flips nothing, so does BIT1 there, BIT1 equal to BIT0
  // flips one bit, and the record data of the last stage is never read
  protected task bit_cases();
    place_t place;
    place = make_place(random.below(ECC_STAGES), MEMORY_WINDOW, 16, 1'b0);
    place.bit0 = random.between(stored_bits(16), 63);
    inject(place, ARM_BUSY);
    place = make_place(random.below(ECC_STAGES), MEMORY_CONTROL, 0, 1'b1);
    place.bit1 = place.bit0;
    inject(place, ARM_BUSY);
    place = make_place(random.below(ECC_STAGES), MEMORY_WINDOW, 16, 1'b1);
    place.bit1 = random.between(stored_bits(16), 63);
    inject(place, ARM_BUSY);
    inject(make_place(ECC_STAGES - 1, MEMORY_RECORD, 0, 1'b0), ARM_BUSY);
    inject(make_place(ECC_STAGES - 1, MEMORY_RECORD, 0, 1'b1), ARM_IDLE);
  endtask

  // Injections on a frame's last slot in stage 0, each armed while the decoder stands with that
  // slot at the step whose write must take it. A record or control injection is taken by the
  // check record of the next frame slot to pass the check step. A window injection is taken by the
  // next write of its bank, and in the advance of a slot's own entry write no tap writes back into
  // the banks of that write, so the case picks one of them. We hold the frame's last LLR slot until
  // the next frame's descriptor is in, then send both frames back to back and hold the next
  // frame's slot at the lead of that step. The watch module of every stage reports the slot
  // standing at the step and the slot whose write takes the injection, and both must be the
  // frame's last.
  protected task last_slot_cases();
    int memories[3] = '{MEMORY_CONTROL, MEMORY_RECORD, MEMORY_WINDOW};
    place_t place;
    foreach (memories[n]) begin
      place = make_place(0, memories[n], 16, 1'b0);
      quiet_decoder();
      owner = good_dec(-1, n == 0 ? SIZE_TAIL_ONLY : SIZE_BEATS);
      last_slot = owner.slots - 1;
      last_frame = owner.describe();
      tb_ecc_watch_clear();
      stop_after_last_slot(place.memory);
      check_stop(place);
      tb_ecc_watch_clear();
      arm(place);
      check_still_armed(place);
      env.llr.release_hold();
      stalls_held = 1'b0;
      random_stalls(30, 8);
      wait_applied(place);
      check_injection(place, ARM_INPUT_STALL);
      check_last_slot_take(place);
    end
    traffic_paused = 1'b0;
  endtask

  function string case_name(int memory);
    if (memory == MEMORY_WINDOW) return "window";
    if (memory == MEMORY_RECORD) return "record";
    return "control";
  endfunction

  // A slot taken off the LLR stream stands at step S of stage 0 after INGRESS_LATENCY - 1 + S
  // advances, counting the one that takes it, because the ingress latency of the latency formula
  // counts the cycle of the transfer. The next frame's slots make every advance but the last
  // slot's own, so the lead is the slot of the next frame to hold back.
  localparam int RECORD_LEAD = INGRESS_LATENCY - 2 + hv_stage_pkg::STEP_CHECK;
  localparam int WINDOW_LEAD = INGRESS_LATENCY - 2 + hv_stage_pkg::STEP_WRITE_TAPS;

  // The owner and a short frame behind it, with the decoder stopped lead + 1 advances after the
  // owner's last slot entered. Stalls of the LLR stream and the outputs are off until the caller
  // draws new ones. An idle LLR cycle between the frames would let an empty slot in, and an output
  // stall could stop the decoder with slots still in its input buffer.
  protected task stop_after_last_slot(int memory);
    tb_dec_job follower = good_dec(-1, SIZE_ONE_BEAT);
    int lead = memory == MEMORY_WINDOW ? WINDOW_LEAD : RECORD_LEAD;
    longint unsigned start = bus.cycle;
    longint unsigned cycle;
    longint unsigned low;
    bit still;
    stalls_held = 1'b1;
    env.llr.stall.set(0, 1);
    env.dec_out.stall.set(0, 1);
    env.soft_out.stall.set(0, 1);
    env.llr.hold(owner, owner.slots - 1);
    env.submit_dec(owner);
    env.submit_dec(follower);
    while ((!env.llr.holding() || !env.dec_desc.idle()) && bus.cycle - start < APPLY_LIMIT)
      env.cycles(1);
    wait_still(20_000, still);
    cycle = bus.cycle;
    low   = bus.advance_low;
    env.llr.hold(follower, lead);
    while (!env.llr.holding() && bus.cycle - start < APPLY_LIMIT) env.cycles(1);
    wait_still(20_000, still);
    if (!still || (bus.cycle - cycle) - (bus.advance_low - low) != longint'(lead) + 1)
      env.shared.error($sformatf(
                       "last-slot case %s: %0d advances for the last slot of %s and %0d slots of the next frame",
                       case_name(
                           memory
                       ),
                       (bus.cycle - cycle) - (bus.advance_low - low),
                       owner.describe(),
                       lead
                       ));
  endtask

  function string slot_text(int valid, int last, int index);
    if (valid == 0) return "an empty slot";
    if (last == 0) return $sformatf("slot %0d", index);
    return $sformatf("slot %0d (last)", index);
  endfunction

  // The slot standing at the check step, or at the entry write step for a window case, must be
  // the owner's last. A window case then takes a bank of that slot's entry write.
  protected function void check_stop(ref place_t place);
    string steps[2] = '{"check", "entry write"};
    string standing = "no report";
    int step = place.memory == MEMORY_WINDOW ? 1 : 0;
    int valid;
    int last;
    int index;
    int stops;
    int banks[$];
    stops = tb_ecc_stopped(step, valid, last, index);
    if (stops > 0) standing = slot_text(valid, last, index);
    if (stops == 0 || valid == 0 || last == 0 || index != last_slot)
      env.shared.error($sformatf(
                       "last-slot case %s: the decoder stopped with %s at the %s step of stage 0, expected the last slot %0d of %s",
                       case_name(
                           place.memory
                       ),
                       standing,
                       steps[step],
                       last_slot,
                       last_frame
                       ));
    if (place.memory != MEMORY_WINDOW) return;

    for (int bank = 0; bank < ECC_WINDOW_BANKS; bank++) begin
      if (tb_ecc_stop_claims(bank) != 0) banks.push_back(bank);
    end
    if (banks.size() == 0) begin
      env.shared.error("last-slot case window: no window bank claimed by the entry write");
      return;
    end
    place.bank = banks[random.below(banks.size())];
    place.bit0 = stored_bit(stored_bits(data_bits(MEMORY_WINDOW, place.bank)),
                            data_bits(MEMORY_WINDOW, place.bank));
  endfunction

  // The write that took the injection must be the check record or the entry write of the owner's
  // last slot
  protected function void check_last_slot_take(place_t place);
    string name = case_name(place.memory);
    string write = "check record";
    string wanted = "check record";
    int window;
    int entry;
    int valid;
    int last;
    int index;
    int takes;
    takes = tb_ecc_taken(window, entry, valid, last, index);
    if (takes == 0) begin
      env.shared.error($sformatf(
                       "last-slot case %s: no stage reported taking injection %0d into %s",
                       name,
                       injections,
                       place_text(
                           place
                       )
                       ));
      return;
    end
    if (window != 0 && entry != 0) write = "entry write";
    else if (window != 0) write = "tap write-back";
    if (place.memory == MEMORY_WINDOW) wanted = "entry write";
    $display("cycle %0d: last-slot case %s: injection %0d into %s taken by the %s of %s of %s",
             bus.cycle, name, injections, place_text(place), write, slot_text(valid, last, index),
             last_frame);
    if (write != wanted || valid == 0 || last == 0 || index != last_slot || takes != 1)
      env.shared.error($sformatf(
                       "last-slot case %s: injection %0d taken by the %s of %s (%0d takes), expected the %s of the last slot %0d",
                       name,
                       injections,
                       write,
                       slot_text(
                           valid, last, index
                       ),
                       takes,
                       wanted,
                       last_slot
                       ));
    else $display("cover ecc_inject_last_slot_top_%s 1", name);
  endfunction

  // An armed injection waits through a commit and takes the first frame of the new bank
  protected task commit_case();
    int entries[PROFILES];
    place_t place;
    place = make_place(random.below(ECC_STAGES), MEMORY_CONTROL, 0, 1'b0);
    quiet_decoder();
    arm(place);
    check_still_armed(place, 1'b1);
    rewrite_entries(entries);
    env.load_bank(entries);
    env.commit();
    check_still_armed(place, 1'b1);
    owner = good_dec();
    env.submit_dec(owner);
    wait_applied(place);
    check_injection(place, ARM_IDLE);
    traffic_paused = 1'b0;
  endtask

  // A window word whose first counted read is the tap of an absent entry: a column whose smallest
  // nonzero delay belongs to an absent entry, from an irregular image or made from a regular one.
  // With the decoder idle the word holds one of the first four slots of the next frame.
  protected task absent_tap_cases();
    int entries[PROFILES];
    int parts[$];
    int image;
    int column;
    int columns;
    int nearest;
    int profile;
    int length;
    place_t place;
    image = -1;
    foreach (env.irregular[n]) begin
      columns = image_columns(env.irregular[n]);
      for (int k = 0; k < columns && image < 0; k++)
      if (tb_image_nearest(env.irregular[n], k) < 0) begin
        image  = env.irregular[n];
        column = k;
      end
    end
    for (int attempt = 0; attempt < 20 && image < 0; attempt++) begin
      int base = env.usable[random.below(env.usable.size())];
      column = random.below(image_columns(base));
      image  = tb_image_leave_nearest(base, column);
    end
    if (image < 0) begin
      env.shared.error("testbench: no table whose column is first read by an absent entry");
      return;
    end
    columns = image_columns(image);
    nearest = -tb_image_nearest(image, column);
    column_parts(columns, column, parts);
    $display("absent entry first: %s column %0d of %0d, nearest delay %0d, parts %p",
             tb_image_name(image), column, columns, nearest, parts);

    quiet_decoder();
    env.choose_entries(3, entries);
    profile = random.below(PROFILES);
    entries[profile] = image;
    env.load_bank(entries);
    env.commit();
    for (int n = 0; n < 3; n++) begin
      place = make_place(random.below(ECC_STAGES), MEMORY_WINDOW, 16, 1'b0);
      place.bank = 4 * parts[random.below(parts.size())] + random.below(4);
      place.bit0 = stored_bit(stored_bits(data_bits(MEMORY_WINDOW, place.bank)),
                              data_bits(MEMORY_WINDOW, place.bank));
      length = nearest + 8 + random.below(40);
      if (length < MIN_FRAME) length = MIN_FRAME;
      idle_jobs.push_back(env.make_dec(profile, length, 0, CHANNEL_AWGN, 3.5));
      inject_idle(place);
    end
    traffic_paused = 1'b0;
  endtask

  // Window words that only the exit reads: every nonzero delay above 31 and frames of 32 slots.
  // The build needs a memory of 59 or more for such a table.
  protected task exit_only_cases();
    int entries[PROFILES];
    int image;
    int profile;
    place_t place;
    image = tb_image_far(env.regular.size() > 0 ? env.regular[0] : env.usable[0]);
    if (image < 0) begin
      $display("no window word read only by the exit: the memory of this build is below 59");
      return;
    end
    quiet_decoder();
    env.choose_entries(3, entries);
    profile = random.below(PROFILES);
    entries[profile] = image;
    env.load_bank(entries);
    env.commit();
    if (env.expected_commit_rule() != 0)
      env.shared.error(
          $sformatf("model: %s breaks rule %0d", tb_image_name(image), env.expected_commit_rule()));
    for (int n = 0; n < 3; n++) begin
      place = make_place(random.below(ECC_STAGES), MEMORY_WINDOW, 16 * (n + 1), 1'b0);
      idle_jobs.push_back(env.make_dec(
                          profile, MIN_FRAME, 0, n == 0 ? CHANNEL_NOISELESS : CHANNEL_AWGN, 2.5));
      idle_jobs.push_back(env.make_dec(profile, MIN_FRAME, 0, CHANNEL_AWGN, 2.5));
      inject_idle(place);
    end
    traffic_paused = 1'b0;
  endtask

  // Double flips in window and record words: one frame carries ECC_UNCORRECTABLE and may differ
  // from the model, every other frame is exact, and the capture keeps the first event until it is
  // cleared. Then a double flip in a control word is fatal until reset.
  task test_ecc_double();
    int entries[PROFILES];
    int widths[$];
    place_t places[$];
    logic [APB_DATA_W-1:0] data;
    int count;
    if (!has_ecc) begin
      ecc_absent();
      return;
    end
    env.choose_mixed_entries(PROFILES - 1, entries);
    env.load_bank(entries);
    env.commit();
    random_stalls(30, 8);
    window_widths(widths);
    foreach (widths[n])
      places.push_back(make_place(random.below(ECC_STAGES), MEMORY_WINDOW, widths[n], 1'b1));
    places.push_back(make_place(random.below(ECC_STAGES), MEMORY_WINDOW, 16, 1'b1));
    places.push_back(make_place(random.below(ECC_STAGES - 1), MEMORY_RECORD, 0, 1'b1));
    places.push_back(make_place(random.below(ECC_STAGES - 1), MEMORY_RECORD, 0, 1'b1));
    places.push_back(make_place(ECC_STAGES - 1, MEMORY_RECORD, 0, 1'b1));
    count = frames > 0 && frames < places.size() ? frames : places.size();

    traffic_stop = 1'b0;
    traffic_paused = 1'b0;
    fork
      traffic();
      stall_changes();
      begin
        for (int n = 0; n < count; n++) begin
          inject(places[n], n == 3 ? ARM_IDLE : n == 4 ? ARM_OUTPUT_STALL : ARM_BUSY);

          // The capture keeps the first event; it is cleared after every second injection
          if (n % 2 == 1) begin
            env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
            env.board.ecc_capture = '0;
            env.check_register(ADDR_ECC_CAPTURE, '0, "ECC_CAPTURE after CLEAR_ECC_CAPTURE");
            env.check_register(ADDR_CTRL, '0, "CTRL after CLEAR_ECC_CAPTURE");
          end
        end

        // CLEAR_COUNTERS clears the ECC counters, with the decoder and encoder idle
        quiet_decoder();
        while (!env.idle()) env.cycles(1);
        env.check_counters();
        env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
        foreach (env.board.counters[n]) env.board.counters[n] = 0;
        env.board.ecc_corrected = 0;
        env.board.ecc_uncorrect = 0;
        env.check_counters();
        traffic_stop = 1'b1;
      end
    join
    $display("ECC: %0d injections, %0d frames flagged, %0d changed frames not compared",
             injections, flagged_frames, env.board.ecc_damaged_frames);
    fatal_case();

    // Clean frames after the reset
    env.setup_tables(PROFILES - 1);
    random_stalls(30, 8);
    for (int n = 0; n < 8; n++) env.submit_dec(good_dec(-1, env.random_size()));
    for (int n = 0; n < 2; n++) env.submit_enc(good_enc());
    env.drain();
  endtask

  // A double flip in a control word: ECC_FATAL and interrupt 11 as well as the uncorrectable
  // event, APB still answering, and only reset clears it. Frames from the arm on are undefined
  // and not compared.
  protected task fatal_case();
    place_t place;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] capture;
    longint unsigned start;
    place = make_place(random.below(ECC_STAGES), MEMORY_CONTROL, 0, 1'b1);
    // Both flips in the check bits, so that the slot's fields still read as stored and the
    // checkers of the stages after it see well-formed traffic until the reset
    place.bit0 = random.between(CONTROL_DATA_BITS, stored_bits(CONTROL_DATA_BITS) - 1);
    place.bit1 = random.between(CONTROL_DATA_BITS, stored_bits(CONTROL_DATA_BITS) - 2);
    if (place.bit1 >= place.bit0) place.bit1++;
    env.irq_enable = env.irq_enable_reset();
    env.write_register(ADDR_IRQ_ENABLE, env.irq_enable);
    env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
    env.board.lenient = 1'b1;
    env.write_register(ADDR_ECC_INJECT, place_value(place, 1'b1));
    $display("cycle %0d: double flip armed in %s, frames from now on are not compared", bus.cycle,
             place_text(place));
    for (int n = 0; n < 3; n++) env.submit_dec(good_dec(-1, SIZE_BEATS));
    start = bus.cycle;
    forever begin
      env.read_register(ADDR_STATUS, data);
      if (data[STATUS_ECC_FATAL] === 1'b1 || bus.cycle - start > APPLY_LIMIT) break;
      env.cycles(8);
    end
    $display("cycle %0d: double flip in %s, STATUS 0x%08h", bus.cycle, place_text(place), data);
    if (data[STATUS_ECC_FATAL] !== 1'b1) begin
      env.shared.error(
          $sformatf(
          "double flip in %s: no ECC_FATAL after %0d cycles", place_text(place), APPLY_LIMIT));
    end else begin
      env.cycles(16);
      env.read_register(ADDR_IRQ_STATUS, data);
      if (data[IRQ_ECC_FATAL] !== 1'b1 || data[IRQ_ECC_UNCORRECTABLE] !== 1'b1)
        env.shared.error($sformatf("IRQ_STATUS 0x%03h after a fatal ECC event", data));
      if (bus.irq !== 1'b1) env.shared.error("irq low after a fatal ECC event");
      env.read_register(ADDR_ECC_UNCORRECT, data);
      if (data == '0) env.shared.error("ECC_UNCORRECT 0 after a fatal ECC event");
      env.read_register(ADDR_ECC_CAPTURE, capture);
      check_capture(capture, place);
      env.read_register(ADDR_ECC_INJECT, data);
      if (data[INJECT_ARM] !== 1'b0)
        env.shared.error($sformatf("ECC_INJECT 0x%08h after the fatal event", data));

      // APB keeps working, and neither clear of CTRL ends ECC_FATAL
      env.check_register(ADDR_ID, ID_VALUE, "ID after a fatal ECC event");
      env.check_register(ADDR_BUILD, env.build_value(), "BUILD after a fatal ECC event");
      env.write_register(ADDR_CTRL,
                         (32'h1 << CTRL_CLEAR_COUNTERS) | (32'h1 << CTRL_CLEAR_ECC_CAPTURE));
      env.cycles(16);
      env.check_register(ADDR_STATUS, 32'h1 << STATUS_ECC_FATAL, "STATUS after clears of CTRL",
                         32'h1 << STATUS_ECC_FATAL);
    end

    env.reset(random.between(1, 12), 1'b0);
    env.check_register(ADDR_STATUS, '0, "STATUS after reset");
    env.check_register(ADDR_IRQ_STATUS, '0, "IRQ_STATUS after reset");
    env.check_register(ADDR_ECC_INJECT, '0, "ECC_INJECT after reset");
    env.check_ecc_registers();
  endtask

  // Without ECC: the four registers read zero and ignore writes, an armed write injects nothing,
  // and frames carry neither ECC bit
  task ecc_absent();
    place_t place;
    env.check_register(ADDR_BUILD, env.build_value(), "BUILD");
    env.check_register(ADDR_IRQ_ENABLE, env.irq_enable_reset(), "IRQ_ENABLE");
    env.setup_tables(PROFILES - 1);
    random_stalls(30, 8);
    for (int n = 0; n < 6; n++) begin
      place = make_place(random.below(ECC_STAGES), random.below(3), 16, random.chance(50));
      env.write_register(ADDR_ECC_INJECT, place_value(place, 1'b1));
      env.check_register(ADDR_ECC_INJECT, '0, "ECC_INJECT without ECC");
      env.write_register(ADDR_CTRL, 32'h1 << CTRL_CLEAR_ECC_CAPTURE);
      env.submit_dec(good_dec(-1, env.random_size()));
      env.submit_dec(good_dec(-1, SIZE_BEATS));
      env.drain();
      env.check_ecc_registers();
      env.check_register(ADDR_STATUS, '0, "STATUS without ECC", 32'h1 << STATUS_ECC_FATAL);
    end
  endtask
endclass
