// Formal harness of hv_secded_encode and hv_secded_decode: clean words, single and double flips
module hv_secded_formal #(
    parameter  int unsigned DATA_W   = 16,
    parameter  int unsigned STORED_W = 22,
    localparam int unsigned INDEX_W  = $clog2(STORED_W)
) (
    input logic [ DATA_W-1:0] data,
    // Stored bits to flip
    input logic [INDEX_W-1:0] first,
    input logic [INDEX_W-1:0] second
);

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

  // Encoder and three decoders
  logic [STORED_W-1:0] codeword;
  logic [STORED_W-1:0] single_word;
  logic [STORED_W-1:0] double_word;

  hv_secded_encode #(
      .DATA_W(DATA_W)
  ) encode (
      .data    (data),
      .codeword(codeword)
  );

  assign single_word = codeword ^ (STORED_W'(1) << first);
  assign double_word = single_word ^ (STORED_W'(1) << second);

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_uncorrectable;

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) clean_decode (
      .codeword     (codeword),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) single_decode (
      .codeword     (single_word),
      .data         (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  hv_secded_decode #(
      .DATA_W(DATA_W)
  ) double_decode (
      .codeword     (double_word),
      .data         (double_data),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  // Properties, with no clock since the code holds no state
  always_comb begin
    flip_in_word : assume (32'(first) < STORED_W && 32'(second) < STORED_W);
    flips_apart : assume (first != second);

    codeword_as_specified : assert (codeword == expected_codeword);
    clean_word_passes : assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    single_flip_corrected :
    assert (single_data == data && single_corrected && !single_uncorrectable);
    double_flip_detected :
    assert (double_data == double_word[DATA_W-1:0] && !double_corrected && double_uncorrectable);
  end

endmodule
