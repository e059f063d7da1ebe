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

  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      table_value[bit_index] = HAMMING_W'(secded_position(bit_index));
    end
    return table_value;
  endfunction

  localparam position_table_t POSITION = position_table();

  logic [HAMMING_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      check ^= POSITION[bit_index] & {HAMMING_W{data[bit_index]}};
    end
  end

  assign codeword = {^{data, check}, check, data};

endmodule
