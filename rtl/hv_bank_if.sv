// Active table bank and the stamps still held by queued or prepared descriptors
interface hv_bank_if;
  import hv_pkg::*;

  logic [$clog2(BANKS)-1:0] active;
  logic [BANKS-1:0] in_use;

  modport owner(input active, output in_use);
  modport registers(output active, input in_use);
endinterface
