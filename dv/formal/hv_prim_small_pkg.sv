// Formal stand-in for hv_prim_pkg with a small flop limit, so a small FIFO takes its RAM form
package hv_prim_pkg;

  localparam int unsigned FLOP_ARRAY_MAX_BITS = 16;

endpackage
