// Check-to-variable messages of one check row from its compressed records
//
// Each edge of column k into check d, at check-order position k*delta + d, gets
// the sign parity of its check XOR its own stored v2c sign, and min2 at the
// column of min1 or min1 elsewhere, reduced by the min-sum offset and floored at
// zero. The offset is taken off both minima of every check once, and each symbol
// then selects by degree between the few checks and columns it can belong to. An
// edge of a column out of use (absent or outside the frame) gets magnitude 0, so
// that the update hands its posterior back unchanged.
module hv_check_expand (
    input hv_pkg::ksel_e ksel,
    input logic [hv_pkg::OFFSET_W-1:0] offset,
    input logic [hv_pkg::MAX_COLUMNS-1:0] in_use,
    input hv_pkg::check_summary_t [hv_pkg::GROUP_LANES-1:0] summary,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0] sign,
    output logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] c2v
);
  import hv_pkg::*;


  function automatic logic [MAG_W-1:0] reduce(logic [MAG_W-1:0] magnitude,
                                              logic [OFFSET_W-1:0] amount);
    logic [MAG_W:0] difference;
    difference = {1'b0, magnitude} - (MAG_W + 1)'(amount);
    return difference[MAG_W] ? '0 : difference[MAG_W-1:0];
  endfunction

  logic [GROUP_LANES-1:0][MAG_W-1:0] low;
  logic [GROUP_LANES-1:0][MAG_W-1:0] high;
  logic [GROUP_LANES-1:0][MAX_COLUMNS-1:0] take_high;
  logic [GROUP_LANES-1:0][MAX_COLUMNS-1:0] take_low;

  // Offset minima, decoded position
  for (genvar check = 0; check < GROUP_LANES; check++) begin : g_check
    assign low[check]  = reduce(summary[check].min1, offset);
    assign high[check] = reduce(summary[check].min2, offset);

    // The column mask joins the position compare rather than the minima, which arrive later
    for (genvar column = 0; column < MAX_COLUMNS; column++) begin : g_column
      assign take_high[check][column] = in_use[column] &&
          summary[check].position == COLUMN_W'(column);
      assign take_low[check][column] = in_use[column] &&
          summary[check].position != COLUMN_W'(column);
    end
  end

  // Per-edge select
  for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_symbol
    logic [KSELS-1:0][MAG_W-1:0] magnitude;
    logic [KSELS-1:0] parity;

    for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
      localparam int unsigned Check = check_of(symbol, ksel_e'(kind));
      localparam int unsigned Column = column_of(symbol, ksel_e'(kind));

      assign magnitude[kind] = ({MAG_W{take_high[Check][Column]}} & high[Check]) |
          ({MAG_W{take_low[Check][Column]}} & low[Check]);
      assign parity[kind] = summary[Check].parity;
    end

    assign c2v[symbol] = {parity[ksel] ^ sign[symbol], magnitude[ksel]};
  end

endmodule
