// Frame records held by one stage
//
// A record is pushed when its frame's first slot enters and is the newest until the next push.
// Records leave in order: each first slot that leaves the stage takes the oldest record that has
// not departed, and each frame's last write-back marks the oldest unfinished one. An entry is
// freed once its record has departed and its frame has finished. With stage gating every held
// record and the arriving one take the marks of their frame number, and a gated frame that arrives
// marked is skipped by the stage.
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
    input marks_t marks,
    output frame_record_t [RECORD_QUEUE-1:0] records,
    output record_index_t newest,

    // Gating of the arriving frame and of the newest one, and the departing record with this
    // advance's mark
    output logic push_skip,
    output logic newest_skip,
    output frame_record_t departing_record
);

  logic [RECORD_QUEUE-1:0] held;
  logic [RECORD_QUEUE-1:0] departed;
  logic [RECORD_QUEUE-1:0] finished;
  record_index_t departing;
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

  // Marks of the arriving record
  logic arriving_hit;
  frame_record_t arriving_record;

  assign arriving_hit = !push_record.error && mark_matches(marks, push_record.number);
  assign push_skip = push_record.profile.gate && (push_record.marked || arriving_hit);

  always_comb begin
    arriving_record = push_record;
    arriving_record.marked = push_record.marked || arriving_hit;
    arriving_record.skipped = push_record.skipped + stage_count_t'(push_skip);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_skip <= 1'b0;
    end else if (push) begin
      newest_skip <= push_skip;
    end
  end

  // Records. The degree is reset so that the slots ahead of the first frame select defined lanes.
  frame_record_t stored[RECORD_QUEUE];
  ksel_e stored_ksel[RECORD_QUEUE];

  always_ff @(posedge clk) begin
    if (push) begin
      stored[next_free] <= arriving_record;
    end
  end

  // Marks of the held records
  logic [RECORD_QUEUE-1:0] hit;
  logic [RECORD_QUEUE-1:0] marked;

  always_comb begin
    for (int entry = 0; entry < RECORD_QUEUE; entry++) begin
      hit[entry] = held[entry] && mark_matches(marks, stored[entry].number);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
    end else if (advance) begin
      for (int entry = 0; entry < RECORD_QUEUE; entry++) begin
        marked[entry] <= marked[entry] || hit[entry];
      end
      if (push) begin
        marked[next_free] <= arriving_record.marked;
      end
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
      records[entry].marked = marked[entry];
    end
  end

  always_comb begin
    departing_record = records[departing];
    departing_record.marked = marked[departing] || hit[departing];
  end

endmodule
