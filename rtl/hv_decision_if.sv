// Hard decisions and reliabilities of one slot from the syndrome unit to the egress
interface hv_decision_if;
  import hv_pkg::*;

  slot_tag_t tag;
  logic [SLOT_SYMBOLS-1:0] hard;
  reliability_slot_t reliability;
  logic record_valid;
  frame_record_t record;
  logic [WEIGHT_W-1:0] syndrome_weight;
  ecc_flags_t ecc;

  modport source(
      output tag,
      output hard,
      output reliability,
      output record_valid,
      output record,
      output syndrome_weight,
      output ecc
  );
  modport sink(
      input tag,
      input hard,
      input reliability,
      input record_valid,
      input record,
      input syndrome_weight,
      input ecc
  );
endinterface
