// Words read from the buffer into Chien search. A codeword's first word is read only while Chien
// search holds its locator record (start_ready).
interface hv_bch_search_if;
  import hv_bch_pkg::*;

  logic  valid;
  word_t data;
  logic  last;
  logic  start_ready;

  modport buffer(output valid, output data, output last, input start_ready);
  modport chien(input valid, input data, input last, output start_ready);
endinterface
