// Channel hard decisions of the slot leaving the stage chain
interface hv_channel_if;
  import hv_pkg::*;

  logic [SLOT_SYMBOLS-1:0] hard;

  modport source(output hard);
  modport sink(input hard);
endinterface
