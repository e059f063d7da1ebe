// Predicted frames in descriptor order, expected counters and interrupts, and measurements
class tb_scoreboard;
  protected virtual tb_fec_if bus;
  protected tb_shared shared;

  tb_dec_job dec_expected[$];
  tb_dec_job soft_expected[$];
  tb_enc_job enc_expected[$];

  // Coded frames waiting for the demapper model
  tb_enc_job loopback[$];
  bit loopback_enabled;

  longint unsigned counters[COUNTERS];
  bit [IRQ_SOURCES-1:0] irq_expected;

  // Sources that a frame changed by an uncorrectable word may or may not have raised, and the
  // corrected counts that such frames may add beyond the prediction
  bit [IRQ_SOURCES-1:0] irq_uncertain;
  longint unsigned corrected_slack;

  // Window memory ECC: expected registers, and the frames that the current injection may flag
  longint unsigned ecc_corrected;
  longint unsigned ecc_uncorrect;
  logic [APB_DATA_W-1:0] ecc_capture;
  tb_dec_job ecc_candidates[$];
  int ecc_damaged_frames;
  protected bit ecc_open;
  protected logic [DEC_USER_W-1:0] ecc_open_allowed;
  protected bit ecc_open_damage;

  // After a fatal ECC event every frame is undefined until reset: beats are taken unchecked
  bit lenient;
  int lenient_beats;

  // Latency checks: off, continuous LLR input, or random LLR gaps
  typedef enum int {
    LATENCY_OFF,
    LATENCY_CONTINUOUS,
    LATENCY_GAPS
  } latency_e;
  latency_e latency_mode;
  bit encoder_timing;

  // Results
  int dec_frames;
  int dec_error_frames;
  int dec_uncorrectable;
  int dec_exact;
  int soft_frames;

  // Stage gating: decoded frames of gated profiles, those that a stage skipped, and the skipped
  // stages of every decoded frame
  int gated_frames;
  int skipped_frames;
  longint unsigned stages_skipped;

  // Beats taken on each decoder output since reset
  longint unsigned dec_beats_taken;
  longint unsigned soft_beats_taken;
  longint unsigned most_lead;
  int enc_frames;
  int latency_checked;
  int latency_failed;
  int first_beat_checked;
  int encoder_slots_timed;
  longint unsigned latency_min;
  longint unsigned latency_max;
  string latency_rows[$];
  int latency_after_gap;
  longint unsigned coded_slots;
  protected bit coded_valid_known;
  protected longint unsigned coded_valid;
  longint unsigned coded_first;
  longint unsigned coded_last;

  function new(virtual tb_fec_if bus, tb_shared shared);
    this.bus = bus;
    this.shared = shared;
    latency_min = '1;
  endfunction

  function bit idle();
    return dec_expected.size() == 0 && soft_expected.size() == 0 && enc_expected.size() == 0 &&
        loopback.size() == 0;
  endfunction

  // Frames in flight are dropped by a reset, and the counters and interrupt status are cleared
  function void flush();
    dec_expected.delete();
    soft_expected.delete();
    enc_expected.delete();
    dec_beats_taken  = 0;
    soft_beats_taken = 0;
    loopback.delete();
    coded_valid_known = 1'b0;
    foreach (counters[n]) counters[n] = 0;
    irq_expected = '0;
    irq_uncertain = '0;
    corrected_slack = 0;
    ecc_corrected = 0;
    ecc_uncorrect = 0;
    ecc_capture = '0;
    ecc_candidates.delete();
    ecc_open = 1'b0;
    lenient  = 1'b0;
  endfunction

  // From now on every frame in flight on dec_out and every new frame may carry the allowed ECC
  // status bits, and with damage set its data may differ when it carries ECC_UNCORRECTABLE. Error
  // frames always have both bits clear.
  function void ecc_open_candidates(logic [DEC_USER_W-1:0] allowed, bit damage);
    ecc_candidates.delete();
    ecc_open = 1'b1;
    ecc_open_allowed = allowed;
    ecc_open_damage = damage;
    foreach (dec_expected[n]) ecc_candidate(dec_expected[n]);
  endfunction

  // ARM has cleared: a frame with no slot accepted by now cannot own the word, and its status
  // bits are compared again
  function void ecc_close_candidates();
    tb_dec_job kept[$];
    ecc_open = 1'b0;
    foreach (ecc_candidates[n]) begin
      if (ecc_candidates[n].entered || ecc_candidates[n].checked) begin
        kept.push_back(ecc_candidates[n]);
      end else begin
        ecc_candidates[n].ecc_allowed = '0;
        ecc_candidates[n].ecc_damage_allowed = 1'b0;
      end
    end
    ecc_candidates = kept;
  endfunction

  protected function void ecc_candidate(tb_dec_job job);
    if (!job.valid()) return;
    job.ecc_allowed = ecc_open_allowed;
    job.ecc_damage_allowed = ecc_open_damage;
    ecc_candidates.push_back(job);
  endfunction

  // Every candidate has left on both outputs
  function bit ecc_candidates_done();
    foreach (ecc_candidates[n]) begin
      if (!ecc_candidates[n].checked || !ecc_candidates[n].soft_checked) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A mismatch of a frame that an uncorrectable word may have changed counts only once its status
  // shows that it was not
  protected function void mismatch(tb_dec_job job, string message);
    if (!job.ecc_damage_allowed) shared.error(message);
    else if (!job.ecc_status_known) job.deferred.push_back(message);
    else if (!job.ecc_damaged) shared.error(message);
  endfunction

  // The frame carries ECC_UNCORRECTABLE: its data, syndrome and corrected counts are the block's own
  protected function void ecc_settle(tb_dec_job job, logic [DEC_USER_W-1:0] user);
    job.ecc_status_known = 1'b1;
    job.ecc_seen = user & USER_ECC_BITS;
    job.ecc_damaged = job.ecc_damage_allowed && user[USER_ECC_UNCORRECTABLE] === 1'b1;
    if (job.ecc_damaged) begin
      ecc_damaged_frames++;
      if (job.uncorrectable()) counters[COUNT_DEC_UNCORRECT]--;
      if (user[USER_UNCORRECTABLE] === 1'b1) begin
        counters[COUNT_DEC_UNCORRECT]++;
        irq_expected[IRQ_DEC_UNCORRECTABLE] = 1'b1;
      end else if (job.uncorrectable()) begin
        irq_uncertain[IRQ_DEC_UNCORRECTABLE] = 1'b1;
      end
      counters[COUNT_CORRECTED_ONES] -= job.corrected_ones;
      counters[COUNT_CORRECTED_ZEROS] -= job.corrected_zeros;
      corrected_slack += longint'(job.length) * SLOT_SYMBOLS;

      // Its posteriors may settle in another stage, so its STAGES is its own too
      counters[COUNT_STAGES_SKIPPED] -= skipped(job.stages);
      counters[COUNT_STAGES_SKIPPED] += skipped(int'(user[USER_STAGES+:4]));
    end else begin
      foreach (job.deferred[n]) shared.error(job.deferred[n]);
    end
    job.deferred.delete();
  endfunction

  // Stages that skipped a frame processed by the given number of stages
  function longint unsigned skipped(int stages);
    return longint'(DECODER_STAGES) - longint'(stages);
  endfunction

  function void expect_dec(tb_dec_job job);
    dec_expected.push_back(job);
    if (ecc_open) ecc_candidate(job);
    if (shared.has_soft) soft_expected.push_back(job);
    else job.soft_checked = 1'b1;
    if (job.valid()) begin
      counters[COUNT_DEC_FRAMES]++;
      counters[COUNT_CORRECTED_ONES] += job.corrected_ones;
      counters[COUNT_CORRECTED_ZEROS] += job.corrected_zeros;
      counters[COUNT_STAGES_SKIPPED] += skipped(job.stages);
      if (job.uncorrectable()) begin
        counters[COUNT_DEC_UNCORRECT]++;
        irq_expected[IRQ_DEC_UNCORRECTABLE] = 1'b1;
      end
      if (job.early()) begin
        counters[COUNT_DEC_EARLY]++;
        irq_expected[IRQ_DEC_EARLY] = 1'b1;
      end
      if (job.missing()) begin
        counters[COUNT_DEC_MISSING]++;
        irq_expected[IRQ_DEC_MISSING] = 1'b1;
      end
    end else begin
      counters[COUNT_DEC_INVALID]++;
      irq_expected[IRQ_DEC_INVALID] = 1'b1;
    end
  endfunction

  function void expect_enc(tb_enc_job job);
    if (job.valid()) begin
      enc_expected.push_back(job);
      counters[COUNT_ENC_FRAMES]++;
      if (job.early()) begin
        counters[COUNT_ENC_EARLY]++;
        irq_expected[IRQ_ENC_EARLY] = 1'b1;
      end
      if (job.missing()) begin
        counters[COUNT_ENC_MISSING]++;
        irq_expected[IRQ_ENC_MISSING] = 1'b1;
      end
    end else begin
      counters[COUNT_ENC_INVALID]++;
      irq_expected[IRQ_ENC_INVALID] = 1'b1;
      job.checked = 1'b1;
    end
  endfunction

  function void clear_measurement();
    coded_slots = 0;
    coded_first = 0;
    coded_last  = 0;
  endfunction

  // Decoded frames

  // First cycle in which a beat is valid
  function void dec_valid(logic last);
    tb_dec_job job;
    if (dec_expected.size() == 0) return;
    job = dec_expected[0];
    if (job.beats_seen == 0) begin
      job.first_beat_valid = bus.cycle;
      job.low_before_first_beat = bus.advance_low;
    end
    if (last === 1'b1) begin
      job.last_beat_valid = bus.cycle;
      job.low_before_last_beat = bus.advance_low;
    end
  endfunction

  function void dec_beat(logic [BEAT_W-1:0] data, logic last, logic [DEC_USER_W-1:0] user);
    tb_dec_job job;
    bit [BEAT_W-1:0] expected;
    bit [BEAT_W-1:0] source;
    bit expected_last;
    logic [DEC_USER_W-1:0] expected_user;
    logic [DEC_USER_W-1:0] mask;
    int index;

    shared.last_activity = bus.cycle;
    dec_beats_taken++;
    if (lenient) begin
      lenient_beat(dec_expected, last, 1'b0);
      return;
    end
    check_lead();
    if (dec_expected.size() == 0) begin
      shared.error($sformatf("dec_out: unexpected beat, tlast %b tuser 0x%012h", last, user));
      return;
    end
    job   = dec_expected[0];
    index = job.beats_seen;
    tb_dec_beat(job.id, index, expected, source);
    expected_last = index == job.beats - 1;
    expected_user = expected_last ? job.user : '0;

    // The ECC bits that the test allows are not predicted, and a frame changed by an
    // uncorrectable word has its own syndrome
    mask = '1;
    if (expected_last) begin
      job.stages_seen = int'(user[USER_STAGES+:4]);
      ecc_settle(job, user);
      mask = ~job.ecc_allowed;
      if (job.ecc_damaged) mask &= ~(USER_SYNDROME | USER_STAGES_FIELD);
    end

    if (data !== expected)
      mismatch(job, $sformatf(
               "dec_out: %s beat %0d of %0d: data expected %h seen %h (differing bits %h)",
               job.describe(),
               index,
               job.beats,
               expected,
               data,
               expected ^ data
               ));
    if (last !== expected_last || (user & mask) !== (expected_user & mask)) begin
      string expected_status = status_text(expected_user);
      string seen_status = status_text(user);
      shared.error($sformatf(
                   "dec_out: %s beat %0d of %0d: tlast expected %b seen %b, tuser expected %s seen %s",
                   job.describe(),
                   index,
                   job.beats,
                   expected_last,
                   last,
                   expected_status,
                   seen_status
                   ));
    end
    if (job.exact() && expected !== source)
      shared.error($sformatf(
                   "model: %s beat %0d: noiseless frame decodes to %h, its source is %h",
                   job.describe(),
                   index,
                   expected,
                   source
                   ));
    else if (job.exact() && data !== source)
      mismatch(job, $sformatf(
               "dec_out: %s beat %0d: noiseless frame decoded to %h, its source is %h",
               job.describe(),
               index,
               data,
               source
               ));
    job.beats_seen++;

    // The frame ends at either tlast, so that one lost beat is reported once
    if (last === 1'b1 || expected_last) begin
      void'(dec_expected.pop_front());
      if (!expected_last) ecc_settle(job, '0);
      job.checked = 1'b1;
      if (job.valid()) dec_frames++;
      else dec_error_frames++;
      if (job.uncorrectable()) dec_uncorrectable++;
      if (job.exact()) dec_exact++;
      if (job.gated) gated_frames++;
      if (job.valid() && job.stages < int'(DECODER_STAGES)) skipped_frames++;
      if (job.valid()) stages_skipped += skipped(job.stages);
      check_latency(job);
      job.release_model();
    end
  endfunction

  // A beat taken unchecked after a fatal ECC event; a frame ends at tlast
  protected function void lenient_beat(ref tb_dec_job pending[$], input logic last,
                                       input bit soft_stream);
    tb_dec_job job;
    lenient_beats++;
    if (pending.size() == 0) return;
    job = pending[0];
    if (soft_stream) job.soft_beats_seen++;
    else job.beats_seen++;
    if (last !== 1'b1) return;
    void'(pending.pop_front());
    if (soft_stream) job.soft_checked = 1'b1;
    else job.checked = 1'b1;
    job.deferred.delete();
    job.release_model();
  endfunction

  // Beats that one decoder output has delivered ahead of the other
  function longint unsigned lead();
    return dec_beats_taken > soft_beats_taken ? dec_beats_taken - soft_beats_taken :
        soft_beats_taken - dec_beats_taken;
  endfunction

  // Each output FIFO holds 16 beats, so one stream can never be more than 16 beats ahead
  protected function void check_lead();
    if (!shared.has_soft || lenient) return;
    if (lead() > most_lead) most_lead = lead();
    if (lead() > longint'(SOFT_FIFO_DEPTH))
      shared.error($sformatf(
                   "dec_out has delivered %0d beats and soft_out %0d since reset, more than %0d apart",
                   dec_beats_taken,
                   soft_beats_taken,
                   SOFT_FIFO_DEPTH
                   ));
  endfunction

  // Soft values, in order and independently of dec_out
  function void soft_beat(logic [SOFT_BEAT_W-1:0] data, logic last);
    tb_dec_job job;
    bit [SOFT_BEAT_W-1:0] expected;
    bit expected_last;
    int index;

    shared.last_activity = bus.cycle;
    soft_beats_taken++;
    if (lenient) begin
      lenient_beat(soft_expected, last, 1'b1);
      return;
    end
    check_lead();
    if (soft_expected.size() == 0) begin
      shared.error($sformatf("soft_out: unexpected beat, tlast %b", last));
      return;
    end
    job   = soft_expected[0];
    index = job.soft_beats_seen;
    tb_dec_soft_beat(job.id, index, expected);
    expected_last = index == job.beats - 1;

    if (data !== expected)
      mismatch(job, $sformatf(
               "soft_out: %s SHIFT %0d beat %0d of %0d: data expected %h seen %h (differing bits %h)",
               job.describe(),
               job.shift,
               index,
               job.beats,
               expected,
               data,
               expected ^ data
               ));
    if (last !== expected_last)
      shared.error($sformatf(
                   "soft_out: %s beat %0d of %0d: tlast expected %b seen %b",
                   job.describe(),
                   index,
                   job.beats,
                   expected_last,
                   last
                   ));
    job.soft_beats_seen++;

    if (last === 1'b1 || expected_last) begin
      void'(soft_expected.pop_front());
      job.soft_checked = 1'b1;
      soft_frames++;
      job.release_model();
    end
  endfunction

  function string status_text(logic [DEC_USER_W-1:0] user);
    return $sformatf(
        "{tag %0d, uncorrectable %b, invalid %b, early %b, missing %b, ECC corrected %b, ECC uncorrectable %b, weight %0d, stages %0d%s}",
        user[15:0],
        user[USER_UNCORRECTABLE],
        user[17],
        user[18],
        user[19],
        user[USER_ECC_CORRECTED],
        user[USER_ECC_UNCORRECTABLE],
        user[42:24],
        user[USER_STAGES+:4],
        user[23:22] != 0 || user[43] != 0 ? ", reserved set" : ""
    );
  endfunction

  // Latency from the last LLR slot to the tlast beat. Cycles with advance low are counted strictly
  // between the two events. A slot N-1 that arrives after a gap inside its frame finds the input
  // buffer empty (the output is always ready here), and the decoder then idles for one cycle
  // that does not delay it, so the difference is one less.
  protected function void check_latency(tb_dec_job job);
    longint unsigned latency;
    longint unsigned stalls;
    longint unsigned expected;
    longint unsigned first_latency;
    longint unsigned first_expected;
    int first_slot;
    string name;
    bit passed;
    if (latency_mode == LATENCY_OFF || !job.valid() || job.last_slot < 0 || job.early()) return;
    if (latency_mode == LATENCY_CONTINUOUS && !job.continuous) return;

    latency  = job.last_beat_valid - job.last_cycle;
    stalls   = job.low_before_last_beat - job.low_through_last;
    expected = longint'(DECODER_LATENCY);
    if (latency_mode == LATENCY_GAPS && job.gap_before_last) expected--;
    passed = latency_mode == LATENCY_CONTINUOUS ? latency == expected : latency - stalls == expected;
    latency_checked++;
    if (job.gap_before_last) latency_after_gap++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    name = pad(job.profile_name, 16);
    latency_rows.push_back($sformatf(
                           "%s %5d %6d %8d %7d  %s",
                           name,
                           job.length,
                           job.user_bits,
                           latency,
                           stalls,
                           passed ? "yes" : "no"
                           ));
    if (!passed) begin
      latency_failed++;
      shared.error($sformatf(
                   "latency: %s B %0d: %s",
                   job.describe(),
                   job.user_bits,
                   $sformatf(
                       "slot N-1 accepted in cycle %0d%s, tlast beat valid in cycle %0d, %0d cycles with %0d of advance low, expected %0d",
                       job.last_cycle,
                       job.gap_before_last ? " after a gap" : "",
                       job.last_beat_valid,
                       latency,
                       stalls,
                       expected
                   )
                   ));
    end

    // First beat of a frame with more than one beat, its descriptor 20 cycles ahead of slot 0. The
    // beat is complete with the slot that holds its bit 127, slot 1 in the full build.
    if (latency_mode == LATENCY_CONTINUOUS && job.user_bits > BEAT_W &&
        job.desc_cycle + 20 <= job.first_cycle) begin
      first_latency  = job.first_beat_valid - job.first_cycle;
      first_slot     = (int'(BEAT_W) - 1) / job.info_bits;
      first_expected = longint'(DECODER_LATENCY) + longint'(first_slot);
      first_beat_checked++;
      if (first_latency != first_expected)
        shared.error($sformatf(
                     "latency: %s B %0d: %s",
                     job.describe(),
                     job.user_bits,
                     $sformatf(
                         "slot 0 accepted in cycle %0d, first beat valid in cycle %0d, %0d cycles, expected %0d",
                         job.first_cycle,
                         job.first_beat_valid,
                         first_latency,
                         first_expected
                     )
                     ));
    end
  endfunction

  // Coded frames

  function void enc_valid();
    tb_enc_job job;
    if (enc_expected.size() == 0) return;
    job = enc_expected[0];
    if (job.slots_seen < job.slots) job.slot_valid[job.slots_seen] = bus.cycle;
  endfunction

  function void enc_slot(logic [SLOT_SYMBOLS-1:0] data, logic last, logic [ENC_USER_W-1:0] user);
    tb_enc_job job;
    bit [SLOT_SYMBOLS-1:0] expected;
    bit expected_last;
    int index;
    int weight;

    shared.last_activity = bus.cycle;
    if (enc_expected.size() == 0) begin
      shared.error($sformatf("enc_out: unexpected slot, tlast %b tuser %0d", last, user));
      return;
    end
    if (coded_slots == 0) coded_first = bus.cycle;
    coded_slots++;
    coded_last = bus.cycle;
    job = enc_expected[0];
    index = job.slots_seen;
    tb_enc_slot(job.id, index, expected);
    tb_enc_observe(job.id, index, data);
    expected_last = index == job.slots - 1;

    if (data !== expected)
      shared.error($sformatf(
                   "enc_out: %s slot %0d: expected %h seen %h (differing bits %h)",
                   job.describe(),
                   index,
                   expected,
                   data,
                   expected ^ data
                   ));
    if (last !== expected_last || user !== ENC_USER_W'(job.tag))
      shared.error($sformatf(
                   "enc_out: %s slot %0d of %0d: tlast expected %b seen %b, tuser expected %0d seen %0d",
                   job.describe(),
                   index,
                   job.slots,
                   expected_last,
                   last,
                   job.tag,
                   user
                   ));
    job.slots_seen++;

    if (last === 1'b1 || expected_last) begin
      void'(enc_expected.pop_front());
      job.checked = 1'b1;
      enc_frames++;
      weight = tb_enc_syndrome(job.id);
      if (weight != 0)
        shared.error($sformatf(
                     "enc_out: %s: coded frame has syndrome weight %0d", job.describe(), weight));
      if (encoder_timing) check_encoder_timing(job);
      if (loopback_enabled) begin
        job.keep = 1'b1;
        loopback.push_back(job);
      end
      job.release_model();
    end
  endfunction

  // Slot t is valid in cycle max(A + ENCODER_LATENCY, V + 1), where V is the cycle in which the
  // slot before it was valid and A the cycle in which the beat holding the slot's last information
  // bit was accepted (the tlast beat when an early tlast cut that bit off, the ignored beat for
  // slot 0 of a frame with B = 0). A slot without information has only the second bound.
  protected function void check_encoder_timing(tb_enc_job job);
    longint unsigned expected;
    longint unsigned arrival;
    bit has_information;
    int last_bit;
    int beat;
    int reported;
    for (int t = 0; t < job.slots; t++) begin
      has_information = 1'b0;
      if (job.user_bits == 0) begin
        has_information = t == 0;
        beat = 0;
      end else if (t * job.info_bits < job.user_bits) begin
        last_bit = (t + 1) * job.info_bits;
        if (last_bit > job.user_bits) last_bit = job.user_bits;
        beat = (last_bit - 1) / BEAT_W;
        if (beat >= job.beats) beat = job.beats - 1;
        has_information = 1'b1;
      end
      arrival = has_information ? job.beat_cycle[beat] + longint'(ENCODER_LATENCY) : 0;
      if (!has_information && !coded_valid_known) begin
        coded_valid_known = 1'b1;
        coded_valid = job.slot_valid[t];
        continue;
      end
      expected = arrival;
      if (coded_valid_known && coded_valid + 1 > expected) expected = coded_valid + 1;
      encoder_slots_timed++;
      if (job.slot_valid[t] != expected && reported < 3) begin
        reported++;
        shared.error($sformatf(
                     "encoder timing: %s slot %0d valid in cycle %0d, expected cycle %0d",
                     job.describe(),
                     t,
                     job.slot_valid[t],
                     expected
                     ));
      end
      coded_valid_known = 1'b1;
      coded_valid = job.slot_valid[t];
    end
  endfunction

  // Timing starts afresh, with the output ready from now on
  function void start_encoder_timing();
    encoder_timing = 1'b1;
    coded_valid_known = 1'b0;
  endfunction
endclass
