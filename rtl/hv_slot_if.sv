// Slot stream between decoder pipeline units, one slot per advance
interface hv_slot_if;
  import hv_pkg::*;

  slot_tag_t tag;
  posterior_slot_t posterior;
  check_record_t check;
  logic record_valid;
  frame_record_t record;
  ecc_flags_t ecc;

  modport source(
      output tag,
      output posterior,
      output check,
      output record_valid,
      output record,
      output ecc
  );
  modport sink(
      input tag,
      input posterior,
      input check,
      input record_valid,
      input record,
      input ecc
  );
endinterface
