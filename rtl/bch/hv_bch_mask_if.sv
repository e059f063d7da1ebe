// Words with their error masks, from Chien search to the output. last_info marks a codeword's last
// information word, last its parity word, which carries the codeword's outcome.
interface hv_bch_mask_if;
  import hv_bch_pkg::*;

  logic valid;
  word_t data;
  word_t mask;
  logic last_info;
  logic last;
  outcome_t outcome;

  modport chien(
      output valid,
      output data,
      output mask,
      output last_info,
      output last,
      output outcome
  );
  modport dec_out(input valid, input data, input mask, input last_info, input last, input outcome);
endinterface
