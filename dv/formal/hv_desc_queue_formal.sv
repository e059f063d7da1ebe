// Formal harness of hv_desc_queue: a bank reads as in use while a queued or popped and not yet
// copied descriptor carries its stamp, and comes into use only after it was active
module hv_desc_queue_formal
  import hv_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              desc_tvalid,
    input logic [DESC_W-1:0] desc_tdata,
    input logic [BANK_W-1:0] active,
    input logic              pop,
    input logic              copy,
    // Marks the accepted descriptor to track
    input logic              track
);

  // Descriptors popped and not yet copied; the scheduler holds one and the encoder one
  localparam int unsigned IN_FLIGHT = 2;
  localparam int unsigned FLIGHT_W = 2;
  localparam int unsigned OPEN_W = 5;
  localparam int unsigned QUEUE_POINTER_W = $clog2(DESC_FIFO_DEPTH);
  localparam int unsigned STAMP_COUNT_W = $clog2(DESC_FIFO_DEPTH + 2);

  logic desc_tready;
  logic head_valid;
  stamped_descriptor_t head;
  logic copied;
  logic [BANK_W-1:0] copied_stamp;

  hv_bank_if bank ();

  assign bank.active = active;

  hv_desc_queue dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .desc_tvalid (desc_tvalid),
      .desc_tready (desc_tready),
      .desc_tdata  (desc_tdata),
      .bank        (bank),
      .head_valid  (head_valid),
      .head        (head),
      .pop         (pop),
      .copied      (copied),
      .copied_stamp(copied_stamp)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The user pops only a waiting descriptor and copies the profiles of the popped ones in order,
  // reporting each one's stamp
  logic [FLIGHT_W-1:0] flight_count_q;
  logic [IN_FLIGHT-1:0][BANK_W-1:0] flight_stamp_q;

  assign copied = copy && flight_count_q != '0;
  assign copied_stamp = flight_stamp_q[0];

  always_comb begin
    if (pop) assume (head_valid && 32'(flight_count_q) - 32'(copied) < IN_FLIGHT);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_count_q <= '0;
    end else begin
      logic [FLIGHT_W-1:0] count;
      logic [IN_FLIGHT-1:0][BANK_W-1:0] stamps;
      count  = flight_count_q;
      stamps = flight_stamp_q;
      if (copied) begin
        stamps = stamps >> BANK_W;
        count  = count - 1'b1;
      end
      if (pop) begin
        stamps[count] = head.stamp;
        count = count + 1'b1;
      end
      flight_count_q <= count;
      flight_stamp_q <= stamps;
    end
  end

  logic accept;

  assign accept = desc_tvalid && desc_tready;

  // Descriptors accepted and not yet copied
  logic [OPEN_W-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + OPEN_W'(accept) - OPEN_W'(copied);
  end

  // Tracked descriptor, stamped in the cycle it is accepted, until its profile is copied
  logic tracked_q;
  logic [BANK_W-1:0] tracked_stamp_q;
  logic [OPEN_W-1:0] ahead_q;
  logic tracked_copy;

  assign tracked_copy = tracked_q && copied && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (!tracked_q && accept && track) begin
      tracked_q <= 1'b1;
      tracked_stamp_q <= active;
      ahead_q <= open_q - OPEN_W'(copied);
    end else if (tracked_copy) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && copied) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Stamps come in use only for the bank active in the cycle before
  logic [BANK_W-1:0] active_q;
  logic [ BANKS-1:0] in_use_q;
  logic              running_q = 1'b0;

  always_ff @(posedge clk) begin
    running_q <= started_q && rst_n;
    active_q  <= active;
    in_use_q  <= bank.in_use;
  end

  // Invariants of the queue and the stamp counts, which make the proof inductive
  logic [BANKS-1:0][STAMP_COUNT_W-1:0] stamps;
  logic located;
  logic [BANK_W-1:0] located_stamp;

  always_comb begin
    stamps = '0;
    for (int unsigned entry = 0; entry < DESC_FIFO_DEPTH; entry++) begin
      stamped_descriptor_t entry_word;
      entry_word = dut.descriptor_queue.g_flops.storage[dut.descriptor_queue.read_pointer
          + QUEUE_POINTER_W'(entry)];
      if (entry < 32'(dut.queue_count)) begin
        for (int b = 0; b < BANKS; b++) begin
          if (entry_word.stamp == BANK_W'(b)) stamps[b] = stamps[b] + 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < IN_FLIGHT; entry++) begin
      if (entry < 32'(flight_count_q)) begin
        for (int b = 0; b < BANKS; b++) begin
          if (flight_stamp_q[entry] == BANK_W'(b)) stamps[b] = stamps[b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    stamped_descriptor_t queue_entry;
    queue_entry = dut.descriptor_queue.g_flops.storage[dut.descriptor_queue.read_pointer
        + QUEUE_POINTER_W'(ahead_q - OPEN_W'(flight_count_q))];
    if (ahead_q < OPEN_W'(flight_count_q)) begin
      located = 1'b1;
      located_stamp = flight_stamp_q[ahead_q[0]];
    end else begin
      located = ahead_q < open_q;
      located_stamp = queue_entry.stamp;
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (dut.descriptor_queue.write_pointer - dut.descriptor_queue.read_pointer
          == QUEUE_POINTER_W'(dut.queue_count));
      queue_count_in_range : assert (32'(dut.queue_count) <= DESC_FIFO_DEPTH);
      queue_ready : assert (dut.desc_ready_q == (32'(dut.queue_count) < DESC_FIFO_DEPTH));
      flight_in_range : assert (32'(flight_count_q) <= IN_FLIGHT);
      open_counted : assert (open_q == OPEN_W'(dut.queue_count) + OPEN_W'(flight_count_q));
      stamps_counted : assert (dut.stamp_count_q == stamps);
      tracked_located : assert (!tracked_q || located && located_stamp == tracked_stamp_q);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        in_use_counted : assert (dut.in_use_q[b] == (dut.stamp_count_q[b] != '0));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      stamp_holds_bank : assert (!tracked_q || bank.in_use[tracked_stamp_q]);
      no_overflow : assert (!accept || !dut.unused_queue_full);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_stamp
    always_comb begin
      if (running_q) begin
        stamp_of_active_bank : assert (!bank.in_use[b] || in_use_q[b] || active_q == BANK_W'(b));
      end
    end
  end

endmodule
