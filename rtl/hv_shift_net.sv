// Per-column rotation of one check row inside its lane groups
//
// Every column k of a slot is rotated by its own r(k) inside its delta lanes,
// from natural order into check order, or back again when INVERSE is set. The
// network is a five-step segmented barrel per lane group: step b rotates a lane's
// column by 2^b mod delta when bit b of r(k) is set, and the steps compose modulo
// delta. We chose the barrel over one decoded 24-to-1 select per lane because it
// needs under half the multiplexer inputs (about 1,500 against 3,300 per bit of a
// row) and no select arithmetic, at a depth of five narrow selects.
module hv_shift_net #(
    parameter int unsigned WIDTH = 8,
    parameter bit INVERSE = 0
) (
    input hv_pkg::ksel_e ksel,
    input hv_pkg::rotation_t [hv_pkg::MAX_COLUMNS-1:0] rotation,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0][WIDTH-1:0] lanes_in,
    output logic [hv_pkg::SLOT_SYMBOLS-1:0][WIDTH-1:0] lanes_out
);
  import hv_pkg::*;

  localparam int unsigned STEPS = ROT_W;

  // Lane that a symbol takes at one step, itself when the step or an unsupported degree moves nothing
  function automatic int unsigned step_source(int unsigned symbol, ksel_e kind, int unsigned step);
    int unsigned delta;
    int unsigned shift;
    int unsigned base;
    if (!ksel_supported(kind)) return symbol;
    delta = delta_of(kind);
    shift = (1 << step) % delta;
    base  = symbol - symbol % delta;
    if (INVERSE) return base + (symbol % delta + delta - shift) % delta;
    return base + (symbol % delta + shift) % delta;
  endfunction

  // Split so that a coverage build does not see one variable feeding itself
  logic [STEPS:0][SLOT_SYMBOLS-1:0][WIDTH-1:0] step_lanes  /* verilator split_var */;

  assign step_lanes[0] = lanes_in;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_symbol
      logic [KSELS-1:0] move;
      logic [KSELS-1:0][WIDTH-1:0] moved;

      // Candidate per degree
      for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
        localparam int unsigned Source = step_source(symbol, ksel_e'(kind), step);
        localparam int unsigned Column = column_of(symbol, ksel_e'(kind));

        if (Source == symbol) begin : g_still
          assign move[kind]  = 1'b0;
          assign moved[kind] = step_lanes[step][symbol];
        end else begin : g_moving
          assign move[kind]  = rotation[Column][step];
          assign moved[kind] = step_lanes[step][Source];
        end
      end

      assign step_lanes[step+1][symbol] = move[ksel] ? moved[ksel] : step_lanes[step][symbol];
    end
  end

  assign lanes_out = step_lanes[STEPS];

endmodule
