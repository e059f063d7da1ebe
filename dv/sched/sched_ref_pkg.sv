// Reference of the decoder front end: profiles, frame records and the slots entering the chain
package sched_ref_pkg;
  import hv_pkg::*;

  // Descriptor as accepted, with the profile of its stamped bank at that moment
  typedef struct {
    logic [TAG_W-1:0] tag;
    int unsigned profile_index;
    int unsigned length;
    int unsigned shorten;
    int unsigned stamp;
    bit enabled;
    profile_t profile;
  } accepted_descriptor_t;

  typedef struct {
    llr_slot_t llr;
    bit last;
    longint unsigned accepted_at;
  } accepted_slot_t;

  // A non-empty slot entering the chain, and the cycle its LLR slot was accepted if it has one
  typedef struct {
    slot_tag_t tag;
    bit record_valid;
    frame_record_t record;
    posterior_slot_t posterior;
    bit from_input;
    longint unsigned accepted_at;
  } chain_slot_t;

  // Code format
  function automatic int unsigned check_degree(ksel_e ksel);
    case (ksel)
      KSEL_6:  return 6;
      KSEL_12: return 12;
      KSEL_18: return 18;
      default: return 24;
    endcase
  endfunction

  function automatic bit degree_supported(ksel_e ksel);
    int unsigned k = check_degree(ksel);
    return SLOT_SYMBOLS % k == 0 && k % LANE_GROUPS == 0;
  endfunction

  function automatic int unsigned column_width(ksel_e ksel);
    return SLOT_SYMBOLS / check_degree(ksel);
  endfunction

  function automatic int unsigned slot_information_bits(ksel_e ksel);
    return SLOT_SYMBOLS - 3 * column_width(ksel);
  endfunction

  function automatic int unsigned parity_of_row(ksel_e ksel, int unsigned row);
    return (check_degree(ksel) / LANE_GROUPS) * (LANE_GROUPS - 2 + row) - 1;
  endfunction

  // Information index of every symbol, -1 at parity symbols
  function automatic void information_positions(ksel_e ksel, output int position[SLOT_SYMBOLS]);
    int next = 0;
    for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      int unsigned column = symbol / column_width(ksel);
      bit parity = 1'b0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        parity |= column == parity_of_row(ksel, row);
      end
      position[symbol] = parity ? -1 : next;
      if (!parity) begin
        next++;
      end
    end
  endfunction

  // Random profile that meets the commit rules
  function automatic bit column_delays_legal(int unsigned delay[ROWS], int parity_row);
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (int'(row) == parity_row && delay[row] != 0) begin
        return 1'b0;
      end
      if (parity_row >= 0 && int'(row) != parity_row && delay[row] == 0) begin
        return 1'b0;
      end
      if (delay[row] != 0 && delay[row] < SPACING) begin
        return 1'b0;
      end
      if (delay[row] % 4 == 0 && delay[row] != 0) begin
        return 1'b0;
      end
      for (int unsigned other = 0; other < row; other++) begin
        if (delay[row] % 4 == delay[other] % 4) begin
          return 1'b0;
        end
        if (delay[row] != 0 && delay[other] != 0
            && (delay[row] > delay[other] ? delay[row] - delay[other] : delay[other] - delay[row])
            < SPACING) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic profile_t random_profile();
    profile_t profile;
    ksel_e ksel;
    int unsigned modulus;
    int unsigned columns;
    bit supported;

    supported = 1'b0;
    while (!supported) begin
      ksel = ksel_e'($urandom_range(3, 0));
      supported = degree_supported(ksel);
    end
    columns = check_degree(ksel);
    modulus = $urandom_range(MAX_MEMORY + 1, 28);

    profile.gate = 1'($urandom);
    profile.ksel = ksel;
    profile.offset = OFFSET_W'($urandom);
    profile.soft_shift = SOFT_SHIFT_W'($urandom_range(MAX_SOFT_SHIFT, 0));
    profile.modulus = MODULUS_W'(modulus);
    for (int unsigned column = 0; column < MAX_COLUMNS; column++) begin
      int unsigned delay[ROWS];
      int parity_row = -1;
      bit legal;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (column == parity_of_row(ksel, row)) begin
          parity_row = int'(row);
        end
      end
      legal = column >= columns;
      while (!legal) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          delay[row] = int'(row) == parity_row ? 0 : $urandom_range(modulus - 1, 0);
        end
        legal = column_delays_legal(delay, parity_row);
      end
      for (int unsigned row = 0; row < ROWS; row++) begin
        profile.delay[row][column] = column < columns ? DELAY_W'(delay[row]) : DELAY_W'($urandom);
        profile.rotation[row][column] = column < columns ?
            ROT_W'($urandom_range(column_width(ksel) - 1, 0)) : ROT_W'($urandom);
      end
    end
    return profile;
  endfunction

  // Frame record of a descriptor
  function automatic frame_record_t expected_record(accepted_descriptor_t descriptor,
                                                    bit shortening);
    frame_record_t record = '0;
    int unsigned memory = int'(descriptor.profile.modulus) - 1;
    int unsigned data_slots = descriptor.length > memory ? descriptor.length - memory : 0;
    int unsigned information = slot_information_bits(descriptor.profile.ksel);
    longint unsigned capacity = longint'(data_slots) * information;
    bit valid = descriptor.enabled && descriptor.length >= MIN_FRAME
        && descriptor.length <= MAX_FRAME && longint'(descriptor.shorten) <= capacity
        && (shortening || descriptor.shorten == 0);

    record.tag = descriptor.tag;
    if (!valid) begin
      record.error = 1'b1;
      return record;
    end
    record.length = FRAME_LEN_W'(descriptor.length);
    record.data_slots = FRAME_LEN_W'(data_slots);
    record.bits = BITS_W'(capacity - longint'(descriptor.shorten));
    record.forced_slot = SLOT_INDEX_W'((capacity - longint'(descriptor.shorten)) / information);
    record.forced_info = INFO_W'((capacity - longint'(descriptor.shorten)) % information);
    record.profile = descriptor.profile;
    return record;
  endfunction

  // Posteriors of slot y of a frame: saturated LLRs, 127 where the information bit is forced
  function automatic posterior_slot_t expected_posteriors(frame_record_t record, int unsigned y,
                                                          llr_slot_t llr);
    posterior_slot_t posterior;
    int position[SLOT_SYMBOLS];
    longint unsigned information = longint'(slot_information_bits(record.profile.ksel));

    information_positions(record.profile.ksel, position);
    for (int unsigned symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      int value = int'($signed(llr[symbol]));
      if (value < -LLR_MAX) begin
        value = -LLR_MAX;
      end
      posterior[symbol] = POST_W'(value);
      if (position[symbol] >= 0
          && longint'(y) * information + longint'(position[symbol]) >= longint'(record.bits)) begin
        posterior[symbol] = POST_W'(POST_MAX);
      end
    end
    return posterior;
  endfunction

  // The slots entering the chain follow from the accepted descriptors and LLR slots alone: an
  // invalid descriptor gives one error marker and owes the discard of the slots through the next
  // tlast, an early tlast is followed by pads, and a missing tlast owes a discard. Frames are
  // numbered from reset, error markers are not.
  class frame_reference;
    bit shortening;
    accepted_descriptor_t descriptors[$];
    accepted_slot_t slots[$];
    int unsigned unlaunched[BANKS];

    bit in_frame;
    frame_record_t record;
    frame_number_t number;
    int unsigned next_index;
    bit padding;
    int unsigned owed_discards;
    int unsigned discarded;
    string failure;

    function new(bit shortening_built);
      shortening = shortening_built;
      flush();
    endfunction

    function void flush();
      descriptors.delete();
      slots.delete();
      foreach (unlaunched[b]) begin
        unlaunched[b] = 0;
      end
      in_frame = 1'b0;
      next_index = 0;
      padding = 1'b0;
      owed_discards = 0;
      number = '0;
    endfunction

    function void add_descriptor(accepted_descriptor_t descriptor);
      descriptors.push_back(descriptor);
      unlaunched[descriptor.stamp]++;
    endfunction

    function void add_slot(accepted_slot_t slot);
      slots.push_back(slot);
    endfunction

    // Drops the slots owed to discards; fails if they have not all been accepted yet
    function bit settle_discards();
      while (owed_discards > 0) begin
        accepted_slot_t slot;
        if (slots.size() == 0) begin
          return 1'b0;
        end
        slot = slots.pop_front();
        discarded++;
        if (slot.last) begin
          owed_discards--;
        end
      end
      return 1'b1;
    endfunction

    // Next non-empty slot; returns 0 with failure set if the accepted input does not give one
    function bit next_slot(output chain_slot_t expected);
      accepted_slot_t slot;
      expected.tag = '0;
      expected.record_valid = 1'b0;
      expected.record = '0;
      expected.posterior = '0;
      expected.from_input = 1'b0;
      expected.accepted_at = 0;

      if (!in_frame) begin
        accepted_descriptor_t descriptor;
        if (descriptors.size() == 0) begin
          failure = "a slot entered with no descriptor accepted for it";
          return 1'b0;
        end
        descriptor = descriptors.pop_front();
        unlaunched[descriptor.stamp]--;
        record = expected_record(descriptor, shortening);
        if (record.error) begin
          expected.tag.error = 1'b1;
          expected.record_valid = 1'b1;
          expected.record = record;
          owed_discards++;
          return 1'b1;
        end
        record.number = number;
        number++;
        in_frame = 1'b1;
        next_index = 0;
        padding = 1'b0;
        expected.record_valid = 1'b1;
        expected.record = record;
      end

      expected.tag.valid = 1'b1;
      expected.tag.first = next_index == 0;
      expected.tag.last  = next_index == 32'(record.length) - 1;
      expected.tag.index = SLOT_INDEX_W'(next_index);

      if (padding) begin
        slot.llr = '0;
        expected.tag.tlast_early = expected.tag.last;
      end else begin
        if (!settle_discards() || slots.size() == 0) begin
          failure =
              $sformatf("slot %0d of a frame entered before its LLR slot was accepted", next_index);
          return 1'b0;
        end
        slot = slots.pop_front();
        expected.from_input = 1'b1;
        expected.accepted_at = slot.accepted_at;
        if (slot.last && !expected.tag.last) begin
          padding = 1'b1;
        end
        if (expected.tag.last && !slot.last) begin
          expected.tag.tlast_missing = 1'b1;
          owed_discards++;
        end
      end
      expected.posterior = expected_posteriors(record, next_index, slot.llr);

      next_index++;
      if (expected.tag.last) begin
        in_frame = 1'b0;
      end
      return 1'b1;
    endfunction

    function bit idle();
      return descriptors.size() == 0 && !in_frame;
    endfunction
  endclass

endpackage
