// Assertions bound to hv_skid_buf
module hv_skid_buf_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // This one checks reset itself, so it is the one assertion here that runs during reset
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !in_ready && !out_valid)
  else $error("transfer offered or accepted during reset");

  controls_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready}))
  else $error("unknown handshake signal");

  output_holds :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("output dropped or changed while stalled");

  // Full throughput: one cycle of out_ready always empties the skid register
  ready_after_drain :
  assert property (out_ready |=> in_ready)
  else $error("in_ready low after a cycle of out_ready");

endmodule
