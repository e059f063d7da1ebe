// Offset min-sum check nodes of one check row, two register stages
//
// The first stage reduces each unit of six v2c messages to min1, min2, the column
// of min1 and the sign parity, as two three-way sorts and one merge. A unit is
// lane u of every lane group, and in the layout build (three groups) lanes u and
// u + 8, so it always belongs to a single check whatever the degree. The second
// stage merges the units d + m*delta of each check d in a two-level tree padded
// with neutral entries, and the new c2v are expanded from its registers. A column
// out of use must send neutral messages, and its new c2v have magnitude 0.
module hv_cn_array (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input hv_pkg::ksel_e ksel,
    input logic [hv_pkg::OFFSET_W-1:0] offset,
    input logic [hv_pkg::MAX_COLUMNS-1:0] in_use,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] v2c,
    output hv_pkg::check_summary_t [hv_pkg::GROUP_LANES-1:0] summary,
    output logic [hv_pkg::SLOT_SYMBOLS-1:0] sign,
    output logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] c2v
);
  import hv_pkg::*;

  localparam int unsigned UNIT_EDGES = 6;
  localparam int unsigned TRIPLES = UNIT_EDGES / 3;
  localparam int unsigned UNIT_LEAVES = UNIT_EDGES / LANE_GROUPS;
  localparam int unsigned UNITS = GROUP_LANES / UNIT_LEAVES;
  localparam int unsigned MERGE_WAYS = 4;
  localparam check_summary_t NEUTRAL = '{
      min1: MAG_W'(MAG_MAX),
      min2: MAG_W'(MAG_MAX),
      position: '0,
      parity: 1'b0
  };

  // Unit member m is lane group m mod G of leaf u + (m / G) * UNITS
  function automatic int unsigned member_symbol(int unsigned unit, int unsigned member);
    return (member % LANE_GROUPS) * GROUP_LANES + (member / LANE_GROUPS) * UNITS + unit;
  endfunction

  // Unit in merge way m of check d, UNITS when the way is empty
  function automatic int unsigned way_unit(int unsigned check, int unsigned way, ksel_e kind);
    int unsigned delta;
    if (!ksel_supported(kind)) return UNITS;
    delta = delta_of(kind);
    if (check >= delta || way >= UNITS / delta) return UNITS;
    return check + way * delta;
  endfunction

  function automatic logic layout_fits();
    int unsigned delta;
    if (UNIT_LEAVES * LANE_GROUPS != UNIT_EDGES) return 1'b0;
    for (int kind = 0; kind < KSELS; kind++) begin
      if (ksel_supported(ksel_e'(kind))) begin
        delta = delta_of(ksel_e'(kind));
        if (UNITS % delta != 0 || UNITS / delta > MERGE_WAYS) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic check_summary_t sort3(logic [2:0][MAG_W-1:0] magnitude,
                                           logic [2:0][COLUMN_W-1:0] column, logic [2:0] negative);
    logic first_below_second;
    logic first_below_third;
    logic second_below_third;
    check_summary_t sorted;
    first_below_second = magnitude[0] <= magnitude[1];
    first_below_third = magnitude[0] <= magnitude[2];
    second_below_third = magnitude[1] <= magnitude[2];
    sorted.parity = ^negative;
    if (first_below_second && first_below_third) begin
      sorted.min1 = magnitude[0];
      sorted.position = column[0];
      sorted.min2 = second_below_third ? magnitude[1] : magnitude[2];
    end else if (!first_below_second && second_below_third) begin
      sorted.min1 = magnitude[1];
      sorted.position = column[1];
      sorted.min2 = first_below_third ? magnitude[0] : magnitude[2];
    end else begin
      sorted.min1 = magnitude[2];
      sorted.position = column[2];
      sorted.min2 = first_below_second ? magnitude[0] : magnitude[1];
    end
    return sorted;
  endfunction

  // The three compares are independent, so one comparator delay per merge
  function automatic check_summary_t merge(check_summary_t left, check_summary_t right);
    check_summary_t merged;
    merged.parity = left.parity ^ right.parity;
    if (left.min1 <= right.min1) begin
      merged.min1 = left.min1;
      merged.position = left.position;
      merged.min2 = left.min2 <= right.min1 ? left.min2 : right.min1;
    end else begin
      merged.min1 = right.min1;
      merged.position = right.position;
      merged.min2 = right.min2 <= left.min1 ? right.min2 : left.min1;
    end
    return merged;
  endfunction

  if (!layout_fits()) begin : g_layout_check
    $error("hv_cn_array: lane groups do not form six-edge units of one check");
  end

  logic [SLOT_SYMBOLS-1:0] v2c_sign;
  check_summary_t [UNITS-1:0] unit_next;
  check_summary_t [UNITS-1:0] unit_result;
  logic [SLOT_SYMBOLS-1:0] unit_sign;
  ksel_e unit_ksel;
  logic [OFFSET_W-1:0] unit_offset;
  logic [MAX_COLUMNS-1:0] unit_in_use;
  check_summary_t [GROUP_LANES-1:0] check_next;
  check_summary_t [GROUP_LANES-1:0] check_summary;
  logic [SLOT_SYMBOLS-1:0] check_sign;
  ksel_e check_ksel;
  logic [OFFSET_W-1:0] check_offset;
  logic [MAX_COLUMNS-1:0] check_in_use;

  for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_sign
    assign v2c_sign[symbol] = v2c[symbol][MSG_W-1];
  end

  // Unit reduction
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    logic [UNIT_EDGES-1:0][MAG_W-1:0] magnitude;
    logic [UNIT_EDGES-1:0][COLUMN_W-1:0] column;
    logic [UNIT_EDGES-1:0] negative;
    check_summary_t [TRIPLES-1:0] triple;

    for (genvar member = 0; member < UNIT_EDGES; member++) begin : g_member
      localparam int unsigned Symbol = member_symbol(unit, member);
      logic [KSELS-1:0][COLUMN_W-1:0] member_column;

      for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
        assign member_column[kind] = COLUMN_W'(column_of(Symbol, ksel_e'(kind)));
      end

      assign magnitude[member] = v2c[Symbol][MAG_W-1:0];
      assign negative[member] = v2c[Symbol][MSG_W-1];
      assign column[member] = member_column[ksel];
    end

    for (genvar part = 0; part < TRIPLES; part++) begin : g_triple
      assign triple[part] = sort3(magnitude[3*part+:3], column[3*part+:3], negative[3*part+:3]);
    end

    assign unit_next[unit] = merge(triple[0], triple[1]);
  end

  // Stage one registers
  always_ff @(posedge clk) begin
    if (advance) begin
      unit_result <= unit_next;
      unit_sign   <= v2c_sign;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_ksel   <= KSEL_6;
      unit_offset <= '0;
      unit_in_use <= '0;
    end else if (advance) begin
      unit_ksel   <= ksel;
      unit_offset <= offset;
      unit_in_use <= in_use;
    end
  end

  // Check merge
  for (genvar check = 0; check < GROUP_LANES; check++) begin : g_check
    check_summary_t [MERGE_WAYS-1:0] way;

    for (genvar index = 0; index < MERGE_WAYS; index++) begin : g_way
      check_summary_t [KSELS-1:0] candidate;

      for (genvar kind = 0; kind < KSELS; kind++) begin : g_kind
        localparam int unsigned Unit = way_unit(check, index, ksel_e'(kind));

        if (Unit < UNITS) begin : g_used
          assign candidate[kind] = unit_result[Unit];
        end else begin : g_empty
          assign candidate[kind] = NEUTRAL;
        end
      end

      assign way[index] = candidate[unit_ksel];
    end

    assign check_next[check] = merge(merge(way[0], way[1]), merge(way[2], way[3]));
  end

  // Stage two registers
  always_ff @(posedge clk) begin
    if (advance) begin
      check_summary <= check_next;
      check_sign    <= unit_sign;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_ksel   <= KSEL_6;
      check_offset <= '0;
      check_in_use <= '0;
    end else if (advance) begin
      check_ksel   <= unit_ksel;
      check_offset <= unit_offset;
      check_in_use <= unit_in_use;
    end
  end

  hv_check_expand expand (
      .ksel(check_ksel),
      .offset(check_offset),
      .in_use(check_in_use),
      .summary(check_summary),
      .sign(check_sign),
      .c2v(c2v)
  );

  assign summary = check_summary;
  assign sign = check_sign;

endmodule
