// Error locator record of one codeword, from the key-equation unit to Chien search
interface hv_bch_locator_if;
  import hv_bch_pkg::*;

  logic valid;
  logic ready;
  locator_record_t record;

  modport source(output valid, input ready, output record);
  modport sink(input valid, output ready, input record);
endinterface
