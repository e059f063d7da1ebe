// Random helpers of the primitive testbenches
package tb_prim_pkg;

  localparam int unsigned MAX_WORD_WIDTH = 1024;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Callers cast the result to their width
  function automatic logic [MAX_WORD_WIDTH-1:0] random_bits(int unsigned width);
    logic [MAX_WORD_WIDTH-1:0] word = '0;
    for (int offset = 0; offset < width; offset += 32) begin
      word = (word << 32) | MAX_WORD_WIDTH'($urandom);
    end
    return word;
  endfunction

endpackage
