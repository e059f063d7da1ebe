// Formal stand-in for hv_ram_1r1w whose read data is any value, for proofs that hold whatever the
// table holds
module hv_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 8,
    parameter bit SAME_ADDRESS_OK = 1'b0,
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign read_data = any_data;

  logic unused_inputs;
  assign unused_inputs = ^{
    clk, rst_n, write_enable, write_address, write_data, read_enable, read_address, SAME_ADDRESS_OK
  };

endmodule
