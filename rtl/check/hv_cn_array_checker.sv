// Assertions bound to hv_cn_array
module hv_cn_array_checker (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input hv_pkg::ksel_e ksel,
    input logic [hv_pkg::MAX_COLUMNS-1:0] in_use,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] v2c,
    input hv_pkg::ksel_e check_ksel,
    input logic [hv_pkg::MAX_COLUMNS-1:0] check_in_use,
    input hv_pkg::check_summary_t [hv_pkg::GROUP_LANES-1:0] summary,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0] sign,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] c2v
);
  import hv_pkg::*;

  localparam int unsigned LATENCY = 2;
  localparam logic [MSG_W-1:0] NEUTRAL = {1'b0, MAG_W'(MAG_MAX)};
  localparam int unsigned FILL_W = $clog2(LATENCY + 1);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // The data registers have no reset, so the outputs mean something only after two advances
  logic [FILL_W-1:0] filled;
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (advance && !loaded) begin
      filled <= filled + FILL_W'(1);
    end
  end

  assign loaded = filled == FILL_W'(LATENCY);

  // Degree of the row on the outputs
  logic supported;
  int unsigned columns;
  int unsigned delta;

  assign supported = ksel_supported(check_ksel);
  assign columns = columns_of(check_ksel);
  assign delta = delta_of(check_ksel);

  advance_known :
  assert property (!$isunknown(advance))
  else $error("unknown advance");

  hold_while_stalled :
  assert property (loaded && !advance |=> $stable(summary) && $stable(sign) && $stable(c2v))
  else $error("outputs changed without an advance");

  for (genvar check = 0; check < GROUP_LANES; check++) begin : g_check
    minima_ordered :
    assert property (loaded |-> summary[check].min1 <= summary[check].min2)
    else
      $error("check %0d: min1 %0d above min2 %0d", check, summary[check].min1, summary[check].min2);

    position_in_range :
    assert property (loaded && supported && check < delta |-> 32'(summary[check].position) < columns)
    else $error("check %0d: position %0d for K = %0d", check, summary[check].position, columns);
  end

  // Columns out of use: neutral in, sign 0 and magnitude 0 out
  logic [SLOT_SYMBOLS-1:0] input_unused;
  logic [SLOT_SYMBOLS-1:0] output_unused;

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      input_unused[symbol]  = ksel_supported(ksel) && !in_use[column_of(symbol, ksel)];
      output_unused[symbol] = supported && !check_in_use[column_of(symbol, check_ksel)];
    end
  end

  for (genvar symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin : g_symbol
    unused_column_neutral :
    assert property (advance && input_unused[symbol] |-> v2c[symbol] == NEUTRAL)
    else $error("symbol %0d: v2c %0h of a column out of use", symbol, v2c[symbol]);

    unused_column_silent :
    assert property (loaded && output_unused[symbol] |->
        !sign[symbol] && c2v[symbol][MAG_W-1:0] == '0)
    else $error("symbol %0d: sign %b, c2v %0h out of use", symbol, sign[symbol], c2v[symbol]);
  end

endmodule

bind hv_cn_array hv_cn_array_checker cn_array_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .ksel(ksel),
    .in_use(in_use),
    .v2c(v2c),
    .check_ksel(check_ksel),
    .check_in_use(check_in_use),
    .summary(summary),
    .sign(sign),
    .c2v(c2v)
);
