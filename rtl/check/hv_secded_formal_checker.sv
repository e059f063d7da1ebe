// SECDED encoding and the decoding of clean, single-flip and double-flip words, as in its formal
// proof
module hv_secded_formal_checker #(
    parameter  int unsigned DATA_W   = 16,
    parameter  int unsigned STORED_W = 22,
    localparam int unsigned INDEX_W  = $clog2(STORED_W)
) (
    input logic                clk,
    input logic [  DATA_W-1:0] data,
    input logic [STORED_W-1:0] codeword,
    input logic [ INDEX_W-1:0] first,
    input logic [ INDEX_W-1:0] second,
    input logic [STORED_W-1:0] single_word,
    input logic [STORED_W-1:0] double_word,
    input logic [  DATA_W-1:0] clean_data,
    input logic                clean_corrected,
    input logic                clean_uncorrectable,
    input logic [  DATA_W-1:0] single_data,
    input logic                single_corrected,
    input logic                single_uncorrectable,
    input logic [  DATA_W-1:0] double_data,
    input logic                double_corrected,
    input logic                double_uncorrectable
);

  default clocking @(posedge clk);
  endclocking

  // Code as the specification defines it, written apart from the package
  function automatic int unsigned hamming_bits();
    int unsigned bits = 1;
    while ((1 << bits) < DATA_W + bits + 1) bits++;
    return bits;
  endfunction

  localparam int unsigned HAMMING_W = hamming_bits();

  if (DATA_W + HAMMING_W + 1 != STORED_W) begin : g_width_check
    $error("DATA_W %0d gives %0d stored bits, not %0d", DATA_W, DATA_W + HAMMING_W + 1, STORED_W);
  end

  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    int unsigned position = 3;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      while ($countones(position) == 1) position++;
      table_value[bit_index] = HAMMING_W'(position);
      position++;
    end
    return table_value;
  endfunction

  localparam position_table_t POSITION = position_table();

  logic [HAMMING_W-1:0] expected_check;
  logic [ STORED_W-1:0] expected_codeword;

  always_comb begin
    expected_check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (data[bit_index]) expected_check ^= POSITION[bit_index];
    end
  end

  assign expected_codeword = {^{expected_check, data}, expected_check, data};

  // Flags for the messages, corrected then uncorrectable
  logic [1:0] clean_flags;
  logic [1:0] single_flags;
  logic [1:0] double_flags;

  assign clean_flags  = {clean_corrected, clean_uncorrectable};
  assign single_flags = {single_corrected, single_uncorrectable};
  assign double_flags = {double_corrected, double_uncorrectable};

  // Flips the proof leaves free
  flips_as_drawn :
  assert property (32'(first) < STORED_W && 32'(second) < STORED_W && first != second &&
                   single_word == (codeword ^ (STORED_W'(1) << first)) &&
                   double_word == (single_word ^ (STORED_W'(1) << second)))
  else $error("flips of bits %0d and %0d", $sampled(first), $sampled(second));

  // Code
  codeword_as_specified :
  assert property (codeword == expected_codeword)
  else $error("data %h encoded as %h", $sampled(data), $sampled(codeword));

  // Decoding
  clean_word_passes :
  assert property (clean_data == data && !clean_corrected && !clean_uncorrectable)
  else $error("data %h, flags %b", $sampled(clean_data), $sampled(clean_flags));

  single_flip_corrected :
  assert property (single_data == data && single_corrected && !single_uncorrectable)
  else $error("bit %0d flipped, flags %b", $sampled(first), $sampled(single_flags));

  double_flip_detected :
  assert property (double_data == double_word[DATA_W-1:0] && !double_corrected &&
                   double_uncorrectable)
  else
    $error("bits %0d, %0d flipped: %b", $sampled(first), $sampled(second), $sampled(double_flags));

endmodule
