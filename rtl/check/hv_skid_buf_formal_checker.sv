// Order of hv_skid_buf against a queue, as in its formal proof
module hv_skid_buf_formal_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Words accepted and not yet passed on, oldest first
  logic [WIDTH-1:0] words[$];
  int unsigned word_count;
  logic [WIDTH-1:0] expected_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (out_valid && out_ready && words.size() != 0) void'(words.pop_front());
      if (in_valid && in_ready) words.push_back(in_data);
    end
    word_count <= words.size();
    expected_head <= words.size() != 0 ? words[0] : '0;
  end

  output_in_order :
  assert property (out_valid |-> word_count != 0 && out_data == expected_head)
  else $error("output %h where the oldest word is %h", $sampled(out_data), $sampled(expected_head));

endmodule
