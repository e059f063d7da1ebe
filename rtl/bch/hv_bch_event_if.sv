// Events and state that the codec's registers count and report
interface hv_bch_event_if;
  import hv_bch_pkg::*;

  // Encoder: a codeword's parity word sent on cw_out, a message cut at MAX_INFO_WORDS
  logic message_sent;
  logic enc_framing;
  logic enc_active;

  // Decoder input: a one-word packet, or a packet without tlast by its last allowed word
  logic dec_framing;

  // Decoder output: a codeword's last information word sent on msg_out, with its outcome
  logic codeword_sent;
  outcome_t outcome;
  logic dec_active;

  modport enc(output message_sent, output enc_framing, output enc_active);
  modport syndrome(output dec_framing);
  modport dec_out(output codeword_sent, output outcome);
  modport top(output dec_active);
  modport regs(
      input message_sent,
      input enc_framing,
      input enc_active,
      input dec_framing,
      input codeword_sent,
      input outcome,
      input dec_active
  );
endinterface
