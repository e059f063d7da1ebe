// Register accesses between the APB completer and the register file that it serves
interface hv_reg_access_if;
  import hv_pkg::*;

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned STROBE_W = APB_DATA_W / 8;

  // Setup phase
  logic setup;
  logic error;
  logic late;
  logic [APB_DATA_W-1:0] read_value;

  // Wait state of a late read
  logic [APB_DATA_W-1:0] late_value;

  // Access phase
  logic write;
  logic [INDEX_W-1:0] index;
  logic [APB_DATA_W-1:0] data;
  logic [STROBE_W-1:0] strobe;
  logic [APB_DATA_W-1:0] mask;

  modport completer(
      output setup,
      input error,
      input late,
      input read_value,
      input late_value,
      output write,
      output index,
      output data,
      output strobe,
      output mask
  );

  modport registers(
      input setup,
      output error,
      output late,
      output read_value,
      output late_value,
      input write,
      input index,
      input data,
      input strobe,
      input mask
  );

  modport target(input write, input index, input data, input mask);
endinterface
