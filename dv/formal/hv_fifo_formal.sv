// Formal harness of hv_fifo: tracked-word order, occupancy and flags
module hv_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    // Marks the push to track
    input logic             track
);

  logic [      WIDTH-1:0] pop_data;
  logic                   full;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;

  hv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  logic push_accepted;
  logic pop_accepted;

  assign pop_accepted  = pop && !empty;
  assign push_accepted = push && (!full || pop_accepted);

  // Occupancy model
  logic [COUNT_WIDTH-1:0] model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_WIDTH'(push_accepted) - COUNT_WIDTH'(pop_accepted);
    end
  end

  // Tracked word
  logic                   tracked_q;
  logic [      WIDTH-1:0] tracked_data_q;
  logic [COUNT_WIDTH-1:0] ahead_q;
  logic                   tracked_pop;

  assign tracked_pop = tracked_q && pop_accepted && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (!tracked_q && push_accepted && track) begin
      tracked_q <= 1'b1;
      tracked_data_q <= push_data;
      ahead_q <= count - COUNT_WIDTH'(pop_accepted);
    end else if (tracked_pop) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && pop_accepted) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      count_matches_model : assert (count == model_count);
      count_in_range : assert (32'(count) <= DEPTH);
      empty_matches_count : assert (empty == (count == '0));
      full_matches_count : assert (full == (32'(count) == DEPTH));
      tracked_inside : assert (!tracked_q || ahead_q < count);
      tracked_in_order : assert (!tracked_pop || pop_data == tracked_data_q);
    end
  end

  // Head holds while not popped
  logic stalled_q;
  logic [WIDTH-1:0] stalled_data_q;

  always_ff @(posedge clk) begin
    stalled_q <= started_q && rst_n && !empty && !pop;
    stalled_data_q <= pop_data;
  end

  always_comb begin
    if (rst_n) begin
      head_holds : assert (!stalled_q || pop_data == stalled_data_q);
    end
  end

endmodule
