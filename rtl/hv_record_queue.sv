// Frame records held by one stage
//
// A record is pushed when its frame's first slot enters and is the newest until the next push.
// Records leave in order: each first slot that leaves the stage takes the oldest record that has
// not departed, and each frame's last write-back marks the oldest unfinished one. An entry is
// freed once its record has departed and its frame has finished.
module hv_record_queue
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic push,
    input frame_record_t push_record,
    input logic depart,
    input logic finish,
    output frame_record_t [RECORD_QUEUE-1:0] records,
    output record_index_t newest,
    output record_index_t departing
);

  logic [RECORD_QUEUE-1:0] held;
  logic [RECORD_QUEUE-1:0] departed;
  logic [RECORD_QUEUE-1:0] finished;
  record_index_t oldest;
  record_index_t next_free;
  record_index_t finishing;
  logic free;

  assign free = advance && held[oldest] && departed[oldest] && finished[oldest];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      departed <= '0;
      finished <= '0;
      oldest <= '0;
      next_free <= '0;
      newest <= '0;
      departing <= '0;
      finishing <= '0;
    end else begin
      if (free) begin
        held[oldest] <= 1'b0;
        oldest <= oldest + 1'b1;
      end
      if (depart) begin
        departed[departing] <= 1'b1;
        departing <= departing + 1'b1;
      end
      if (finish) begin
        finished[finishing] <= 1'b1;
        finishing <= finishing + 1'b1;
      end
      if (push) begin
        held[next_free] <= 1'b1;
        departed[next_free] <= 1'b0;
        finished[next_free] <= 1'b0;
        newest <= next_free;
        next_free <= next_free + 1'b1;
      end
    end
  end

  // Records. The degree is reset so that the slots ahead of the first frame select defined lanes.
  frame_record_t stored[RECORD_QUEUE];
  ksel_e stored_ksel[RECORD_QUEUE];

  always_ff @(posedge clk) begin
    if (push) begin
      stored[next_free] <= push_record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_ksel <= '{default: KSEL_6};
    end else if (push) begin
      stored_ksel[next_free] <= push_record.profile.ksel;
    end
  end

  always_comb begin
    for (int entry = 0; entry < RECORD_QUEUE; entry++) begin
      records[entry] = stored[entry];
      records[entry].profile.ksel = stored_ksel[entry];
    end
  end

endmodule
