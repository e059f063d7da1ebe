// Encoder frame: descriptor, information packet and the predicted coded frame
class tb_enc_job extends tb_job;
  int beats;
  int slots;
  int data_slots;
  int info_bits;
  int user_bits;
  int slots_seen;
  bit keep;

  // Timing at enc_in_* and enc_out_*
  longint unsigned beat_cycle[];
  longint unsigned slot_valid[];

  function void release_model();
    if (sent && checked && !keep) tb_enc_free(id);
  endfunction
endclass
