// Assertions bound to hv_fifo
module hv_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   full,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  // disable iff reads current values, which would check the edge that ends reset against inputs
  // driven during reset, so the reset is sampled like everything else. The formatter splits this
  // line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic push_accepted;
  logic pop_accepted;

  assign pop_accepted  = pop && !empty;
  assign push_accepted = push && (!full || pop_accepted);

  // Caller
  push_when_full :
  assert property (push && full |-> pop)
  else $error("push into a full FIFO without a pop");

  pop_when_empty :
  assert property (pop |-> !empty)
  else $error("pop from an empty FIFO");

  // Occupancy
  controls_known :
  assert property (!$isunknown({push, pop, full, empty, count}))
  else $error("unknown FIFO control");

  count_in_range :
  assert property (32'(count) <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  empty_matches_count :
  assert property (empty == (count == '0))
  else $error("empty disagrees with count %0d", count);

  full_matches_count :
  assert property (full == (count == COUNT_WIDTH'(DEPTH)))
  else $error("full disagrees with count %0d", count);

  count_follows_transfers :
  assert property (1'b1 |=> count == $past(
      count
  ) + COUNT_WIDTH'($past(
      push_accepted
  )) - COUNT_WIDTH'($past(
      pop_accepted
  )))
  else $error("count %0d does not follow the accepted pushes and pops", count);

  // Head
  head_holds :
  assert property (!empty && !pop |=> $stable(pop_data))
  else $error("head changed without a pop");

endmodule
