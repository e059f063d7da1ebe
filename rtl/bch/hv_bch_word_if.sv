// Codeword words from the syndrome unit into the buffer, last on a codeword's parity word
interface hv_bch_word_if;
  import hv_bch_pkg::*;

  logic  valid;
  logic  ready;
  word_t data;
  logic  last;

  modport source(output valid, input ready, output data, output last);
  modport sink(input valid, output ready, input data, input last);
endinterface
