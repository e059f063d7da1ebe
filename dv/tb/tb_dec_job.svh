// Decoder frame: descriptor, LLR packet and the predicted decoded frame
class tb_dec_job extends tb_job;
  int slots;
  int last_slot;
  int beats;
  int user_bits;
  int info_bits;
  logic [DEC_USER_W-1:0] user;
  longint unsigned corrected_ones;
  longint unsigned corrected_zeros;
  int beats_seen;
  int shift;

  // Stage gating: GATE of the frame's profile, the model's stages and lowest settling stage, and
  // the STAGES of its status once seen
  bit gated;
  int stages;
  int settled;
  int stages_seen = -1;

  // Soft stream, checked on its own
  int soft_beats_seen;
  bit soft_checked;

  // Window memory ECC: the status bits that an injection lets this frame carry, whether an
  // uncorrectable word may then change its data, and the bits seen. Comparisons of a frame that
  // may be changed wait for its status.
  logic [DEC_USER_W-1:0] ecc_allowed;
  bit ecc_damage_allowed;
  bit ecc_status_known;
  bit ecc_damaged;
  logic [DEC_USER_W-1:0] ecc_seen;
  string deferred[$];

  // Timing at llr_* and dec_out_*, and whether a slot has been accepted
  bit entered;
  longint unsigned first_cycle;
  longint unsigned second_cycle;
  longint unsigned previous_cycle;
  longint unsigned last_cycle;
  longint unsigned low_through_first;
  longint unsigned low_through_last;
  bit continuous;
  bit gap_before_last;
  longint unsigned first_beat_valid;
  longint unsigned last_beat_valid;
  longint unsigned low_before_last_beat;
  longint unsigned low_before_first_beat;

  function bit exact();
    return (flags & FLAG_EXACT) != 0;
  endfunction

  function bit uncorrectable();
    return (flags & FLAG_UNCORRECTABLE) != 0;
  endfunction

  function void release_model();
    if (sent && checked && soft_checked) tb_dec_free(id);
  endfunction
endclass
