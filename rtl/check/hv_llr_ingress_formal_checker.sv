// Slot order, room and tlast of the LLR input buffer, and the scheduler's pop rule that its formal
// proof assumes
module hv_llr_ingress_formal_checker
  import hv_pkg::*;
#(
    parameter  int unsigned BUFFER_DEPTH   = 2,
    localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      accept,
    input logic [    LLR_SLOT_W-1:0] llr_tdata,
    input logic                      llr_tlast,
    input logic                      advance,
    input logic                      take,
    input logic                      pop_next,
    input logic                      pop,
    input logic [BUFFER_COUNT_W-1:0] count,
    input logic                      held_one,
    input logic                      held_two,
    input logic                      head_last,
    input logic                      second_last,
    input logic [    LLR_SLOT_W-1:0] head
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  typedef struct packed {
    logic [LLR_SLOT_W-1:0] data;
    logic last;
  } slot_t;

  // Slots accepted and not yet popped
  slot_t accepted[$];
  int unsigned waiting;
  slot_t first;
  logic second_slot_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      if (pop && accepted.size() != 0) void'(accepted.pop_front());
      if (accept) accepted.push_back('{data: llr_tdata, last: llr_tlast});
    end
  end

  always_comb begin
    waiting = accepted.size();
    first = waiting > 0 ? accepted[0] : '0;
    second_slot_last = waiting > 1 ? accepted[1].last : 1'b0;
  end

  // Scheduler's pop rule
  pop_decided_ahead :
  assert property ($past(rst_n) |-> pop == $past(pop_next))
  else $error("input buffer pop not decided in the cycle before");

  pop_next_has_slot :
  assert property (pop_next |-> (pop ? held_two : held_one))
  else $error("pop decided for a slot that will not be there");

  take_in_advance :
  assert property (take |-> advance)
  else $error("slot taken outside an advance");

  // Order, room and tlast
  count_matches :
  assert property (32'(count) == waiting)
  else $error("buffer count %0d, %0d slots accepted and not popped", $sampled(count), waiting);

  no_overflow :
  assert property (accept |-> 32'(count) - 32'(pop) < BUFFER_DEPTH)
  else $error("LLR slot accepted into a full buffer");

  pops_in_order :
  assert property (pop |-> waiting != 0 && head == first.data)
  else $error("popped slot is not the oldest accepted slot");

  head_last_kept :
  assert property (waiting > 0 |-> head_last == first.last)
  else $error("tlast of the head slot lost");

  second_last_kept :
  assert property (waiting > 1 |-> second_last == second_slot_last)
  else $error("tlast of the second slot lost");

endmodule
