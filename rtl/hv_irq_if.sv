// Interrupt sources, status and enables between a register file and its interrupt unit
interface hv_irq_if #(
    parameter int unsigned SOURCES = 1
);
  logic [SOURCES-1:0] set;
  logic [SOURCES-1:0] status;
  logic [SOURCES-1:0] enable;
  logic irq;

  modport unit(input set, output status, output enable, output irq);
  modport registers(output set, input status, input enable, input irq);
endinterface
