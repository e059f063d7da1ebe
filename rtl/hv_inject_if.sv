// Armed ECC injection of one stage and the answers of the memories that take it
interface hv_inject_if;
  import hv_pkg::*;

  localparam int unsigned FLIP_W = 2 ** ECC_BIT_W;

  logic pending;
  ecc_memory_e memory;
  logic [ECC_BANK_W-1:0] bank;
  logic [FLIP_W-1:0] flip;
  logic window_taken;
  logic window_written;
  logic record_taken;
  logic record_written;

  modport latch(
      output pending,
      output memory,
      output bank,
      output flip,
      input window_taken,
      input window_written,
      input record_taken,
      input record_written
  );
  modport record(
      input pending,
      input memory,
      input bank,
      input flip,
      output record_taken,
      output record_written
  );
endinterface
