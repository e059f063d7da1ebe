// Decoder advance and egress credit
interface hv_flow_if;
  logic advance_next;
  logic credit;

  modport scheduler(output advance_next, input credit);
  modport egress(input advance_next, output credit);
  modport follower(input advance_next);
endinterface
