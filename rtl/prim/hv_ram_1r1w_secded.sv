// One-read one-write flop RAM of extended Hamming codewords
//
// The caller encodes the word and registers it, and the flip mask is XORed into the stored bits
// only, so an injected error looks exactly like an upset. The decoder sits between the row select
// and the read register, so the corrected data and its two flags are registered together and held
// until the next read. Whether that read counts is up to the caller.
module hv_ram_1r1w_secded
  import hv_prim_pkg::*;
#(
    parameter int unsigned DEPTH = 19,
    parameter int unsigned DATA_W = 16,
    localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W),
    localparam int unsigned ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [       CODE_W-1:0] write_codeword,
    input  logic [       CODE_W-1:0] write_flip,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [       DATA_W-1:0] read_data,
    output logic                     read_corrected,
    output logic                     read_uncorrectable
);

  localparam int unsigned ROWS = 2 ** ADDRESS_WIDTH;

  if (DEPTH * CODE_W > FLOP_ARRAY_MAX_BITS) begin : g_size_check
    $error("hv_ram_1r1w_secded: %0d x %0d bits is past the flop limit", DEPTH, CODE_W);
  end

  // Storage
  logic [CODE_W-1:0] storage [DEPTH];
  logic [CODE_W-1:0] row_code[ ROWS];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_codeword ^ write_flip;
    end
  end

  // Addresses past DEPTH read a zero codeword, which decodes clean
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    if (row < DEPTH) begin : g_stored
      assign row_code[row] = storage[row];
    end else begin : g_empty
      assign row_code[row] = '0;
    end
  end

  // Correction before the read register
  logic [DATA_W-1:0] row_data;
  logic row_corrected;
  logic row_uncorrectable;

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) decode (
      .codeword(row_code[read_address]),
      .data(row_data),
      .corrected(row_corrected),
      .uncorrectable(row_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= row_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_corrected <= 1'b0;
      read_uncorrectable <= 1'b0;
    end else if (read_enable) begin
      read_corrected <= row_corrected;
      read_uncorrectable <= row_uncorrectable;
    end
  end

endmodule
