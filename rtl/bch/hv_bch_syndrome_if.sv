// Syndrome record of one codeword, from the syndrome unit to the key-equation unit
interface hv_bch_syndrome_if;
  import hv_bch_pkg::*;

  logic valid;
  logic ready;
  syndrome_record_t record;

  modport source(output valid, input ready, output record);
  modport sink(input valid, output ready, input record);
endinterface
