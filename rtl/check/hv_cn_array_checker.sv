// Assertions bound to hv_cn_array
module hv_cn_array_checker (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input hv_pkg::ksel_e check_ksel,
    input hv_pkg::check_summary_t [hv_pkg::GROUP_LANES-1:0] summary,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0] sign,
    input logic [hv_pkg::SLOT_SYMBOLS-1:0][hv_pkg::MSG_W-1:0] c2v
);
  import hv_pkg::*;

  localparam int unsigned LATENCY = 2;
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

endmodule

bind hv_cn_array hv_cn_array_checker cn_array_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .check_ksel(check_ksel),
    .summary(summary),
    .sign(sign),
    .c2v(c2v)
);
