// One pair: a descriptor with a frame on each lane, decoder or encoder
class tb_bond_pair;
  bit encoder;
  tb_dec_job dec[LANES];
  tb_enc_job enc[LANES];

  // Framing case of each lane's LLR packet, and the flags that the shell writes for it
  shape_e shape[LANES];
  int arg[LANES];
  int flags[LANES];
  logic [BOND_DEC_USER_W-1:0] user;

  // Beats taken on dec_out, and whether the pair is left unchecked after a lockstep fault
  int beats_seen;
  bit unchecked;

  // Edge at which u_lane0 took the pair's last slot
  longint unsigned instance_last;

  function tb_job lane_job(int lane);
    if (encoder) return enc[lane];
    return dec[lane];
  endfunction

  function int tag();
    return lane_job(0).tag;
  endfunction

  // Valid descriptor whose lanes' flags reach the status, the counters and the interrupts
  function bit flags_written(int lane);
    return !encoder && dec[lane].valid() && flags[lane] != 0;
  endfunction

  function string describe();
    string text = lane_job(0).describe();
    if (encoder) return {"encoder pair ", text};
    return $sformatf("pair %s, lane 0 %s, lane 1 %s", text, case_text(0), case_text(1));
  endfunction

  function string case_text(int lane);
    case (shape[lane])
      SHAPE_EARLY: return $sformatf("tlast on slot %0d", arg[lane]);
      SHAPE_MISSING: return $sformatf("tlast %0d slots late", arg[lane]);
      SHAPE_ANY: return $sformatf("%0d slots", arg[lane]);
      default: return "framed";
    endcase
  endfunction
endclass
