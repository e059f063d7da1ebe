// Assertions on a record queue of hv_bch_top and the handshakes on either side of it
module hv_bch_queue_checker #(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic in_transfer;
  logic out_transfer;

  assign in_transfer  = in_valid && in_ready;
  assign out_transfer = out_valid && out_ready;

  controls_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready, count}))
  else $error("unknown record queue control");

  // A source that sees ready low holds its record and offers it again, so the queue must take a
  // record only in the cycle of its transfer, also when a pop makes room in that cycle
  push_is_transfer :
  assert property (1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      in_transfer
  )) - COUNT_W'($past(
      out_transfer
  )))
  else $error("record queue count %0d does not follow the record transfers", count);

endmodule
