// Assertions bound to hv_ram_1r1w
module hv_ram_1r1w_checker #(
    parameter int unsigned DEPTH = 32,
    parameter bit SAME_ADDRESS_OK = 1'b0,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address
);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  enables_known :
  assert property (!$isunknown({write_enable, read_enable}))
  else $error("unknown RAM enable");

  write_in_range :
  assert property (write_enable |-> 32'(write_address) < DEPTH)
  else $error("write address %0d past depth %0d", write_address, DEPTH);

  read_in_range :
  assert property (read_enable |-> 32'(read_address) < DEPTH)
  else $error("read address %0d past depth %0d", read_address, DEPTH);

  if (!SAME_ADDRESS_OK) begin : g_no_collision
    read_write_apart :
    assert property (write_enable && read_enable |-> write_address != read_address)
    else $error("read and write of address %0d in one cycle", write_address);
  end

endmodule
