// Slot commands from the frame scheduler and input buffer state from the LLR ingress
interface hv_ingress_if;
  import hv_pkg::*;

  // Scheduler to ingress, registered and meant for the advance of the same cycle (discard for
  // any cycle). The record is the scheduler's queue head, stable while record_valid is high.
  // pop_next is the exception: the pop already decided for the next cycle, which the ingress needs
  // for its registered tready.
  logic pop_next;
  logic take;
  logic discard;
  slot_tag_t tag;
  logic [SLOT_SYMBOLS-1:0] forced;
  logic record_valid;
  frame_record_t record;

  // Ingress to scheduler, registered
  logic held_one;
  logic held_two;
  logic head_last;
  logic second_last;

  modport scheduler(
      output pop_next,
      output take,
      output discard,
      output tag,
      output forced,
      output record_valid,
      output record,
      input held_one,
      input held_two,
      input head_last,
      input second_last
  );

  modport ingress(
      input pop_next,
      input take,
      input discard,
      input tag,
      input forced,
      input record_valid,
      input record,
      output held_one,
      output held_two,
      output head_last,
      output second_last
  );
endinterface
