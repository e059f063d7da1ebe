// Formal harness of hv_skid_buf: order, occupancy, hold and progress
module hv_skid_buf_formal #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    // Marks the accepted word to track
    input logic             track
);

  localparam int unsigned CAPACITY = 2;
  localparam int unsigned OCCUPANCY_W = 2;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  hv_skid_buf #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Occupancy model
  logic [OCCUPANCY_W-1:0] occupancy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCCUPANCY_W'(in_fire) - OCCUPANCY_W'(out_fire);
    end
  end

  // Tracked word and the cycles of out_ready it has waited through
  logic                   tracked_q;
  logic [      WIDTH-1:0] tracked_data_q;
  logic [OCCUPANCY_W-1:0] ahead_q;
  logic [OCCUPANCY_W-1:0] ready_waits_q;
  logic                   tracked_out;

  assign tracked_out = tracked_q && out_fire && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q <= '0;
      ready_waits_q <= '0;
    end else if (!tracked_q && in_fire && track) begin
      tracked_q <= 1'b1;
      tracked_data_q <= in_data;
      ahead_q <= occupancy_q - OCCUPANCY_W'(out_fire);
      ready_waits_q <= '0;
    end else if (tracked_out) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (out_fire) ahead_q <= ahead_q - 1'b1;
      if (out_ready) ready_waits_q <= ready_waits_q + 1'b1;
    end
  end

  // Stall history for the hold check
  logic stalled_q;
  logic [WIDTH-1:0] stalled_data_q;

  always_ff @(posedge clk) begin
    stalled_q <= started_q && rst_n && out_valid && !out_ready;
    stalled_data_q <= out_data;
  end

  // Properties
  always_comb begin
    if (!rst_n) begin
      quiet_in_reset : assert (!in_ready && !out_valid);
    end else begin
      occupancy_in_range : assert (32'(occupancy_q) <= CAPACITY);
      valid_matches_occupancy : assert (out_valid == (occupancy_q != '0));
      ready_matches_occupancy : assert (in_ready == (32'(occupancy_q) < CAPACITY));
      tracked_inside : assert (!tracked_q || ahead_q < occupancy_q);
      tracked_in_order : assert (!tracked_out || out_data == tracked_data_q);
      tracked_leaves_in_time : assert (!tracked_q || ready_waits_q <= 2'd1);
      output_holds : assert (!stalled_q || out_valid && out_data == stalled_data_q);
    end
  end

endmodule
