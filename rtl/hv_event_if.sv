// Counter and interrupt events, one pulse per cycle per event
interface hv_event_if;
  import hv_pkg::*;

  event_t events;
  logic [COUNT_W-1:0] corrected_ones;
  logic [COUNT_W-1:0] corrected_zeros;

  modport source(output events, output corrected_ones, output corrected_zeros);
  modport sink(input events, input corrected_ones, input corrected_zeros);
endinterface
