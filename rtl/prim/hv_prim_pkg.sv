// Constants shared by the primitives
package hv_prim_pkg;

  // Largest array built from flops, the same limit the layout flow puts on inferred memories
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

endpackage
