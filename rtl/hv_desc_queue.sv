// Descriptor queue of the decoder scheduler and the encoder.
// Each accepted descriptor is stamped with the active table bank and waits in an eight-entry queue.
// A bank stays in use from the cycle after a descriptor stamped with it is accepted until the cycle
// after its profile has been copied, which the user reports on copied and copied_stamp.
module hv_desc_queue
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic clk,
    input logic rst_n,

    input  logic              desc_tvalid,
    output logic              desc_tready,
    input  logic [DESC_W-1:0] desc_tdata,

    hv_bank_if.owner bank,

    // Queue head
    output logic                head_valid,
    output stamped_descriptor_t head,
    input  logic                pop,

    // Profile copied from a stamped bank
    input logic              copied,
    input logic [BANK_W-1:0] copied_stamp
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(DESC_FIFO_DEPTH + 1);
  // Queued descriptors plus the one being copied
  localparam int unsigned STAMP_COUNT_W = $clog2(DESC_FIFO_DEPTH + 2);

  // Stamping
  descriptor_t incoming;
  logic unused_reserved;
  stamped_descriptor_t queue_in;
  logic desc_accept;

  assign incoming = desc_tdata;
  assign unused_reserved = ^incoming.reserved;
  assign desc_accept = desc_tvalid && desc_tready;

  always_comb begin
    queue_in.stamp = bank.active;
    queue_in.shorten = incoming.shorten;
    queue_in.length = incoming.length;
    queue_in.profile = incoming.profile;
    queue_in.tag = incoming.tag;
  end

  // Queue
  logic unused_queue_full;
  logic queue_empty;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_COUNT_W-1:0] queue_count_next;
  logic desc_ready_q;

  hv_fifo #(
      .WIDTH($bits(stamped_descriptor_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) descriptor_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_accept),
      .push_data(queue_in),
      .pop      (pop),
      .pop_data (head),
      .full     (unused_queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign head_valid = !queue_empty;
  assign queue_count_next = queue_count + QUEUE_COUNT_W'(desc_accept) - QUEUE_COUNT_W'(pop);

  // tready is our own register, masked during reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_ready_q <= 1'b1;
    end else begin
      desc_ready_q <= queue_count_next < QUEUE_COUNT_W'(DESC_FIFO_DEPTH);
    end
  end

  assign desc_tready = desc_ready_q && rst_n;

  // Stamps still in use: queued, or popped and not yet copied
  logic [BANKS-1:0][STAMP_COUNT_W-1:0] stamp_count_q;
  logic [BANKS-1:0][STAMP_COUNT_W-1:0] stamp_count_next;
  logic [BANKS-1:0] in_use_q;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      stamp_count_next[b] = stamp_count_q[b]
          + STAMP_COUNT_W'(desc_accept && bank.active == BANK_W'(b))
          - STAMP_COUNT_W'(copied && copied_stamp == BANK_W'(b));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_count_q <= '0;
      in_use_q <= '0;
    end else begin
      stamp_count_q <= stamp_count_next;
      for (int b = 0; b < BANKS; b++) begin
        in_use_q[b] <= stamp_count_next[b] != '0;
      end
    end
  end

  assign bank.in_use = in_use_q;

endmodule
