// Order and occupancy of hv_fifo against a queue, as in its formal proof
module hv_fifo_formal_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic push_accepted;
  logic pop_accepted;

  assign pop_accepted  = pop && !empty;
  assign push_accepted = push && (count != COUNT_WIDTH'(DEPTH) || pop_accepted);

  // Words accepted and not yet popped, oldest first
  logic [WIDTH-1:0] words[$];
  int unsigned word_count;
  logic [WIDTH-1:0] expected_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (pop_accepted && words.size() != 0) void'(words.pop_front());
      if (push_accepted) words.push_back(push_data);
    end
    word_count <= words.size();
    expected_head <= words.size() != 0 ? words[0] : '0;
  end

  // Every accepted word leaves, once, in the order of its push
  count_matches_words :
  assert property (32'(count) == word_count)
  else $error("count %0d with %0d words inside", $sampled(count), $sampled(word_count));

  popped_in_order :
  assert property (pop_accepted |-> pop_data == expected_head)
  else $error("popped %h where the oldest word is %h", $sampled(pop_data), $sampled(expected_head));

endmodule
