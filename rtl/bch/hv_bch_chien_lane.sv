// One quarter of Chien search: 32 bit positions of a word, 32*LANE .. 32*LANE+31. Each position
// tests start[0] + sum_j C_j * alpha^(j b) for zero, a fixed linear map of the running values that
// synthesis reduces to XOR trees, and the root flags are registered in the cycle of the read.
module hv_bch_chien_lane
  import hv_bch_pkg::*;
#(
    parameter int unsigned LANE = 0,
    localparam int unsigned LANE_POSITIONS = 32,
    localparam int unsigned ROOTS_W = $clog2(LANE_POSITIONS + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   enable,
    input  logic [     CORRECTABLE:0][FIELD_W-1:0] values,
    output logic [LANE_POSITIONS-1:0]              mask,
    output logic [       ROOTS_W-1:0]              roots
);

  localparam int unsigned TERMS_W = CORRECTABLE * FIELD_W;

  typedef logic [FIELD_W-1:0][TERMS_W-1:0] position_rows_t;

  // Row r of position b: bit r of alpha^(j b + i) for input bit i of C_j, j = 1 .. t
  function automatic position_rows_t rows_of(int unsigned position);
    position_rows_t rows;
    gf_t column;
    rows = '0;
    for (int unsigned power = 1; power <= CORRECTABLE; power++) begin
      column = alpha_power(power * position);
      for (int unsigned bit_index = 0; bit_index < FIELD_W; bit_index++) begin
        for (int unsigned row = 0; row < FIELD_W; row++) begin
          rows[row][(power-1)*FIELD_W+bit_index] = column[row];
        end
        column = {column[FIELD_W-2:0], 1'b0} ^ (column[FIELD_W-1] ? FIELD_POLY_LOW : '0);
      end
    end
    return rows;
  endfunction

  logic [TERMS_W-1:0] terms;
  logic [LANE_POSITIONS-1:0] found;

  assign terms = values[CORRECTABLE:1];

  // Evaluation per position
  for (genvar position = 0; position < LANE_POSITIONS; position++) begin : g_position
    localparam position_rows_t ROWS = rows_of(LANE * LANE_POSITIONS + position);

    gf_t sum;

    for (genvar row = 0; row < FIELD_W; row++) begin : g_row
      assign sum[row] = values[0][row] ^ (^(terms & ROWS[row]));
    end

    assign found[position] = sum == '0;
  end

  // Root flags of the word read
  always_ff @(posedge clk) begin
    if (enable) mask <= found;
  end

  // Roots of the registered word
  always_comb begin
    roots = '0;
    for (int position = 0; position < LANE_POSITIONS; position++) begin
      roots += ROOTS_W'(mask[position]);
    end
  end

  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
