// Window memory ECC between the stage chain and the register file
interface hv_ecc_if;
  import hv_pkg::*;

  ecc_event_t [STAGES-1:0] events;
  logic inject_arm;
  ecc_inject_t inject;
  logic inject_applied;

  modport chain(output events, input inject_arm, input inject, output inject_applied);
  modport registers(input events, output inject_arm, output inject, input inject_applied);
endinterface
