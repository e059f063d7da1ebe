// Formal harness of the input buffer of hv_llr_ingress: slot order, room and tlast, with the
// scheduler's pop rule as the environment
module hv_llr_ingress_formal
  import hv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  llr_tvalid,
    input logic [LLR_SLOT_W-1:0] llr_tdata,
    input logic                  llr_tlast,
    input logic                  advance_next,
    input logic                  pop_next,
    // Whether the pop decided for the next cycle takes the slot or drops it
    input logic                  take_next,
    // Marks the accepted slot to track
    input logic                  track
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned COUNT_W = 2;

  logic llr_tready;

  hv_ingress_if control ();
  hv_flow_if flow ();
  hv_slot_if chain_in ();
  hv_channel_if channel ();

  hv_llr_ingress #(
      .STATS_EN(1'b0)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata (llr_tdata),
      .llr_tlast (llr_tlast),
      .control   (control),
      .flow      (flow),
      .chain_in  (chain_in),
      .channel   (channel)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Scheduler: it decides each pop a cycle ahead, only for a slot that will still be there after
  // this cycle's pop, and takes a slot only in an advance
  logic take_q;
  logic discard_q;
  logic popping;
  logic slot_ready;

  assign popping = take_q || discard_q;
  assign slot_ready = popping ? control.held_two : control.held_one;

  always_comb begin
    if (pop_next) assume (slot_ready);
    if (pop_next && take_next) assume (advance_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      take_q <= pop_next && take_next;
      discard_q <= pop_next && !take_next;
    end
  end

  assign flow.advance_next = advance_next;
  assign control.pop_next = pop_next;
  assign control.take = take_q;
  assign control.discard = discard_q;
  assign control.tag = '0;
  assign control.forced = '0;
  assign control.record_valid = 1'b0;
  assign control.record = '0;

  logic accept;
  logic pop;

  assign accept = llr_tvalid && llr_tready;
  assign pop = rst_n && (dut.advance_q && take_q || discard_q);

  // Slots accepted and not yet popped
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + COUNT_W'(accept) - COUNT_W'(pop);
  end

  // Tracked slot
  logic tracked_q;
  logic [LLR_SLOT_W-1:0] tracked_data_q;
  logic tracked_last_q;
  logic [COUNT_W-1:0] ahead_q;
  logic tracked_pop;

  assign tracked_pop = tracked_q && pop && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (!tracked_q && accept && track) begin
      tracked_q <= 1'b1;
      tracked_data_q <= llr_tdata;
      tracked_last_q <= llr_tlast;
      ahead_q <= count_q - COUNT_W'(pop);
    end else if (tracked_pop) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      count_matches : assert (dut.count == count_q);
      count_in_range : assert (32'(count_q) <= BUFFER_DEPTH);
      no_overflow : assert (!accept || 32'(count_q) - 32'(pop) < BUFFER_DEPTH);
      no_pop_when_empty : assert (!pop || count_q != '0);
      held_flags :
      assert (control.held_one == (count_q >= 2'd1) && control.held_two == (count_q >= 2'd2));
      tracked_inside : assert (!tracked_q || ahead_q < count_q);
      tracked_in_order : assert (!tracked_pop || dut.head == tracked_data_q);
      tracked_head_last :
      assert (!tracked_q || ahead_q != '0 || control.head_last == tracked_last_q);
      tracked_second_last :
      assert (!tracked_q || ahead_q != 2'd1 || control.second_last == tracked_last_q);
    end
  end

endmodule
