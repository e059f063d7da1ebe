// One hv_ram_1r1w against an array model, with reads of the address being written
module tb_ram_lane
  import tb_prim_pkg::*;
#(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned WIDTH = 12
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned transfers
);

  localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH);

  logic write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [ADDRESS_WIDTH-1:0] read_address;
  logic [WIDTH-1:0] read_data;

  hv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SAME_ADDRESS_OK(1'b1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // Stimulus: a quarter of the cycles with both ports read the address being written
  always @(negedge clk) begin
    write_enable = rst_n && chance(60);
    read_enable = rst_n && chance(60);
    write_address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1, 0));
    read_address = chance(25) ? write_address : ADDRESS_WIDTH'($urandom_range(DEPTH - 1, 0));
    write_data = WIDTH'(random_bits(WIDTH));
  end

  // Scoreboard: read data is checked every cycle, so a word that is not held shows too
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  initial begin
    errors = 0;
    transfers = 0;
    expected_known = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && expected_known && read_data !== expected) begin
      errors++;
      $display("ERROR %m: read %h, expected %h", read_data, expected);
    end
    if (read_enable) begin
      expected = model[read_address];
      expected_known = written[read_address];
      transfers++;
    end
    if (write_enable) begin
      model[write_address]   = write_data;
      written[write_address] = 1'b1;
    end
  end

endmodule
