// Extended Hamming correction of one word
//
// The syndrome names the Hamming position of a single flipped bit, and the parity of the whole
// word tells one flip from two. A single flip in the data is corrected, one in a check bit or the
// parity bit leaves the data as stored, and both count as corrected. Two flips, or a syndrome that
// names no bit of this word, are uncorrectable and the data goes out as stored.
module hv_secded_decode
  import hv_prim_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    localparam int unsigned HAMMING_W = secded_hamming_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1
) (
    input  logic [CODE_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam logic [HAMMING_W-1:0] LAST_POSITION = HAMMING_W'(secded_position(DATA_W - 1));

  logic [DATA_W-1:0] stored;
  logic [DATA_W-1:0][HAMMING_W-1:0] share;
  logic [HAMMING_W-1:0] syndrome;
  logic odd;
  logic known;

  assign stored = codeword[DATA_W-1:0];
  assign odd = ^codeword;

  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_data_bit
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(secded_position(bit_index));

    assign share[bit_index] = POSITION & {HAMMING_W{stored[bit_index]}};
    assign data[bit_index]  = stored[bit_index] ^ (odd && syndrome == POSITION);
  end

  always_comb begin
    syndrome = codeword[DATA_W+:HAMMING_W];
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      syndrome ^= share[bit_index];
    end
  end

  // Positions above the last data bit exist only as check bits. With every position taken by a
  // data or check bit the comparison would be constant, which lint refuses.
  // The one-hot test is written out, because $onehot0 gives two states and would turn a word
  // that is not known into a known flag.
  if (LAST_POSITION == '1) begin : g_every_position
    assign known = 1'b1;
  end else begin : g_some_positions
    assign known = syndrome <= LAST_POSITION || (syndrome & (syndrome - 1'b1)) == '0;
  end

  assign corrected = odd && known;
  assign uncorrectable = odd ? !known : syndrome != '0;

endmodule
