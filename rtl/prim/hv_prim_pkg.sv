// Constants and code helpers shared by the primitives
package hv_prim_pkg;

  // Largest array built from flops, the same limit the layout flow puts on inferred memories
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // Extended Hamming SECDED. A codeword holds the data in its low bits, then the Hamming check
  // bits, then the parity of the whole word. Data bit i sits at Hamming position
  // secded_position(i), the i-th number from 3 up that is not a power of two, and check bit j
  // covers the data bits whose position has bit j set.
  localparam int unsigned SECDED_MAX_HAMMING = 8;

  function automatic int unsigned secded_hamming_bits(int unsigned data_width);
    for (int unsigned bits = 2; bits < SECDED_MAX_HAMMING; bits++) begin
      if ((1 << bits) >= data_width + bits + 1) return bits;
    end
    return SECDED_MAX_HAMMING;
  endfunction

  function automatic int unsigned secded_check_bits(int unsigned data_width);
    return secded_hamming_bits(data_width) + 1;
  endfunction

  function automatic int unsigned secded_position(int unsigned data_bit);
    int unsigned seen = 0;
    for (int unsigned position = 3; position < (1 << SECDED_MAX_HAMMING); position++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == data_bit) return position;
        seen++;
      end
    end
    return 0;
  endfunction

endpackage
