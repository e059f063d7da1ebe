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

  // Occupancy, and the cycles of out_ready that each word inside has waited through, oldest first
  localparam int unsigned CAPACITY = 2;

  logic in_fire;
  logic out_fire;
  logic [1:0] occupancy;
  logic [1:0] ready_waits[CAPACITY];

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy   <= '0;
      ready_waits <= '{default: '0};
    end else begin
      occupancy <= occupancy + 2'(in_fire) - 2'(out_fire);
      if (out_fire) begin
        ready_waits[0] <= occupancy == 2'd2 ? ready_waits[1] + 1'b1 : '0;
        ready_waits[1] <= '0;
      end else if (in_fire) begin
        ready_waits[occupancy[0]] <= '0;
      end
    end
  end

  occupancy_in_range :
  assert property (32'(occupancy) <= CAPACITY)
  else $error("%0d words inside a two-entry buffer", $sampled(occupancy));

  valid_matches_occupancy :
  assert property (out_valid == (occupancy != '0))
  else $error("out_valid %0b with %0d words inside", $sampled(out_valid), $sampled(occupancy));

  ready_matches_occupancy :
  assert property (in_ready == (32'(occupancy) < CAPACITY))
  else $error("in_ready %0b with %0d words inside", $sampled(in_ready), $sampled(occupancy));

  // Progress: a word leaves by its second cycle of out_ready
  word_leaves_in_time :
  assert property (ready_waits[0] <= 2'd1 && ready_waits[1] <= 2'd1)
  else $error("a word waited through more than one cycle of out_ready");

endmodule
