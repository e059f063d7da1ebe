// Extended Hamming check bits of one word
module hv_secded_encode
  import hv_prim_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    localparam int unsigned HAMMING_W = secded_hamming_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] codeword
);

  logic [DATA_W-1:0][HAMMING_W-1:0] share;
  logic [HAMMING_W-1:0] check;

  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_data_bit
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(secded_position(bit_index));

    assign share[bit_index] = POSITION & {HAMMING_W{data[bit_index]}};
  end

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      check ^= share[bit_index];
    end
  end

  assign codeword = {^{data, check}, check, data};

endmodule
