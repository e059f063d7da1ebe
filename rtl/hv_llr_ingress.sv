// LLR input of the decoder: input buffer, channel values and the slot presented to stage 0.
// Slots wait in a two-slot buffer until the scheduler takes one into an advance or drops it. We
// accept a slot only if at most one other will still wait after the scheduler's next pop, so no
// slot queues behind a backlog left by a stall. A taken slot is saturated in one advance-qualified
// register and forced and widened to posteriors in the next, which drives chain_in, and its channel
// hard decisions go through a RAM delay line as long as the chain to meet it at the chain output.
module hv_llr_ingress
  import hv_pkg::*;
#(
    parameter bit STATS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                  llr_tvalid,
    output logic                  llr_tready,
    input  logic [LLR_SLOT_W-1:0] llr_tdata,
    input  logic                  llr_tlast,

    hv_ingress_if.ingress control,
    hv_flow_if.follower flow,
    hv_slot_if.source chain_in,
    hv_channel_if.source channel
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned CHANNEL_DELAY = STAGES * STAGE_LATENCY;
  localparam int unsigned CHANNEL_DEPTH = CHANNEL_DELAY + 1;
  localparam int unsigned CHANNEL_ADDR_W = $clog2(CHANNEL_DEPTH);
  localparam logic [LLR_W-1:0] LLR_MOST_NEGATIVE = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam logic [LLR_W-1:0] LLR_LOWER_LIMIT = LLR_W'(-LLR_MAX);
  localparam posterior_t FORCED_POSTERIOR = POST_W'(POST_MAX);

  // Local advance
  logic advance_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= flow.advance_next;
    end
  end

  // Input buffer
  logic accept;
  logic pop;
  llr_slot_t head;
  logic unused_full;
  logic unused_empty;
  logic [BUFFER_COUNT_W-1:0] count;
  logic [BUFFER_COUNT_W-1:0] count_next;
  logic ready_q;

  assign accept = llr_tvalid && llr_tready;
  assign pop = (advance_q && control.take) || control.discard;

  hv_fifo #(
      .WIDTH(LLR_SLOT_W),
      .DEPTH(BUFFER_DEPTH)
  ) buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept),
      .push_data(llr_tdata),
      .pop      (pop),
      .pop_data (head),
      .full     (unused_full),
      .empty    (unused_empty),
      .count    (count)
  );

  assign count_next = count + BUFFER_COUNT_W'(accept) - BUFFER_COUNT_W'(pop);

  // tready is our own register, masked during reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= count_next < BUFFER_COUNT_W'(BUFFER_DEPTH) + BUFFER_COUNT_W'(control.pop_next);
    end
  end

  assign llr_tready = ready_q && rst_n;

  // tlast of each buffered slot, head first
  logic [BUFFER_DEPTH-1:0] last_q;
  logic [BUFFER_DEPTH-1:0] last_next;
  logic held_one_q;
  logic held_two_q;
  logic [BUFFER_COUNT_W-1:0] remaining;

  assign remaining = count - BUFFER_COUNT_W'(pop);

  always_comb begin
    last_next = pop ? last_q >> 1 : last_q;
    for (int position = 0; position < BUFFER_DEPTH; position++) begin
      if (accept && remaining == BUFFER_COUNT_W'(position)) begin
        last_next[position] = llr_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
      held_one_q <= 1'b0;
      held_two_q <= 1'b0;
    end else begin
      last_q <= last_next;
      held_one_q <= count_next >= BUFFER_COUNT_W'(1);
      held_two_q <= count_next >= BUFFER_COUNT_W'(2);
    end
  end

  assign control.held_one = held_one_q;
  assign control.held_two = held_two_q;
  assign control.head_last = last_q[0];
  assign control.second_last = last_q[1];

  // Saturation to [-15, 15]; pads and empty slots carry zero LLRs
  llr_slot_t saturated;

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      if (head[symbol] == LLR_MOST_NEGATIVE) begin
        saturated[symbol] = LLR_LOWER_LIMIT;
      end else begin
        saturated[symbol] = head[symbol];
      end
    end
  end

  // Channel stage
  slot_tag_t stage_tag_q;
  logic stage_record_valid_q;
  frame_record_t stage_record_q;
  logic [SLOT_SYMBOLS-1:0] stage_forced_q;
  llr_slot_t stage_llr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_tag_q <= '0;
      stage_record_valid_q <= 1'b0;
    end else if (advance_q) begin
      stage_tag_q <= control.tag;
      stage_record_valid_q <= control.record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_q) begin
      if (control.record_valid) begin
        stage_record_q <= control.record;
      end
      stage_forced_q <= control.forced;
      stage_llr_q <= control.take ? saturated : '0;
    end
  end

  // Forcing and posteriors
  posterior_slot_t posterior;
  logic [SLOT_SYMBOLS-1:0] hard;

  always_comb begin
    for (int symbol = 0; symbol < SLOT_SYMBOLS; symbol++) begin
      if (stage_forced_q[symbol]) begin
        posterior[symbol] = FORCED_POSTERIOR;
      end else begin
        posterior[symbol] = {
          {(POST_W - LLR_W) {stage_llr_q[symbol][LLR_W-1]}}, stage_llr_q[symbol]
        };
      end
      hard[symbol] = !stage_forced_q[symbol] && stage_llr_q[symbol][LLR_W-1];
    end
  end

  // Chain input. A slot accepted in cycle a shows in the buffer flags in a + 1, where the scheduler
  // decides to take it. The advance of a + 2 moves it into the channel stage and the advance of
  // a + 3 into these registers, so chain_in presents it in a + 4 (INGRESS_LATENCY) when the decoder
  // advances in every one of those cycles.
  slot_tag_t chain_tag_q;
  logic chain_record_valid_q;
  frame_record_t chain_record_q;
  posterior_slot_t chain_posterior_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_tag_q <= '0;
      chain_record_valid_q <= 1'b0;
    end else if (advance_q) begin
      chain_tag_q <= stage_tag_q;
      chain_record_valid_q <= stage_record_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_q) begin
      if (stage_record_valid_q) begin
        chain_record_q <= stage_record_q;
      end
      chain_posterior_q <= posterior;
    end
  end

  assign chain_in.tag = chain_tag_q;
  assign chain_in.posterior = chain_posterior_q;
  assign chain_in.check = '0;
  assign chain_in.record_valid = chain_record_valid_q;
  assign chain_in.record = chain_record_q;
  assign chain_in.ecc = '0;

  // Channel hard decisions, written as the slot is presented and read back CHANNEL_DELAY advances
  // later. The read address runs one word ahead of the write address.
  if (STATS_EN) begin : g_channel
    logic [CHANNEL_ADDR_W-1:0] write_address_q;
    logic [CHANNEL_ADDR_W-1:0] read_address_q;

    function automatic logic [CHANNEL_ADDR_W-1:0] next_address(logic [CHANNEL_ADDR_W-1:0] address);
      return address == CHANNEL_ADDR_W'(CHANNEL_DEPTH - 1) ? '0 : address + 1'b1;
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_address_q <= '0;
        read_address_q  <= CHANNEL_ADDR_W'(1);
      end else if (advance_q) begin
        write_address_q <= next_address(write_address_q);
        read_address_q  <= next_address(read_address_q);
      end
    end

    hv_ram_1r1w #(
        .DEPTH(CHANNEL_DEPTH),
        .WIDTH(SLOT_SYMBOLS)
    ) delay_line (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (advance_q),
        .write_address(write_address_q),
        .write_data   (hard),
        .read_enable  (advance_q),
        .read_address (read_address_q),
        .read_data    (channel.hard)
    );
  end else begin : g_no_channel
    logic unused_hard;

    assign unused_hard  = ^hard;
    assign channel.hard = '0;
  end

endmodule
