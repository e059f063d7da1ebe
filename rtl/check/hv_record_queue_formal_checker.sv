// Departure order, entry reuse and room of the frame record queue, and the frame timing that its
// formal proof assumes
module hv_record_queue_formal_checker
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             advance,
    input logic                             push,
    input logic          [       TAG_W-1:0] push_tag,
    input logic                             depart,
    input logic                             finish,
    input logic                             free,
    input logic          [RECORD_QUEUE-1:0] held,
    input record_index_t                    oldest,
    input record_index_t                    next_free,
    input record_index_t                    departing,
    input record_index_t                    finishing,
    input logic          [       TAG_W-1:0] departing_tag
);

  localparam int unsigned DEPART_DELAY = STAGE_LATENCY - 1;
  localparam int unsigned FINISH_DELAY = STEP_WRITE;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the other checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  typedef struct packed {
    logic [31:0] pushed_at;
    logic [TAG_W-1:0] tag;
    record_index_t entry;
  } pushed_t;

  typedef struct packed {
    logic [31:0]   pushed_at;
    record_index_t entry;
  } started_t;

  // Advances since reset, records waiting to depart, frames waiting to finish, and entries whose
  // record has not both departed and finished
  logic [31:0] advances_q;
  logic [31:0] last_push_q;
  logic pushed_before_q;
  pushed_t departures[$];
  started_t finishes[$];
  logic [RECORD_QUEUE-1:0] live_q;
  logic [RECORD_QUEUE-1:0] departed_q;
  logic [RECORD_QUEUE-1:0] finished_q;

  // Sampled views of the queue fronts
  logic front_valid;
  pushed_t front;
  logic finish_front_valid;
  started_t finish_front;
  logic successor_valid;
  logic [31:0] successor_pushed_at;

  always_comb begin
    front_valid = departures.size() != 0;
    front = front_valid ? departures[0] : '0;
    finish_front_valid = finishes.size() != 0;
    finish_front = finish_front_valid ? finishes[0] : '0;
    successor_valid = finishes.size() > 1;
    successor_pushed_at = successor_valid ? finishes[1].pushed_at : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advances_q <= '0;
      last_push_q <= '0;
      pushed_before_q <= 1'b0;
      departures.delete();
      finishes.delete();
      live_q <= '0;
      departed_q <= '0;
      finished_q <= '0;
    end else if (advance) begin
      logic [RECORD_QUEUE-1:0] departed;
      logic [RECORD_QUEUE-1:0] finished;
      departed = departed_q;
      finished = finished_q;
      advances_q <= advances_q + 1;
      if (depart && front_valid) begin
        departed[front.entry] = 1'b1;
        void'(departures.pop_front());
      end
      if (finish && finish_front_valid) begin
        finished[finish_front.entry] = 1'b1;
        void'(finishes.pop_front());
      end
      if (push) begin
        departures.push_back('{pushed_at: advances_q, tag: push_tag, entry: next_free});
        finishes.push_back('{pushed_at: advances_q, entry: next_free});
        departed[next_free] = 1'b0;
        finished[next_free] = 1'b0;
        last_push_q <= advances_q;
        pushed_before_q <= 1'b1;
      end
      departed_q <= departed;
      finished_q <= finished;
      for (int e = 0; e < RECORD_QUEUE; e++) begin
        live_q[e] <= (push && next_free == record_index_t'(e)) || live_q[e]
            && !(departed[e] && finished[e]);
      end
    end
  end

  // Frame timing of the stage
  push_on_advance :
  assert property (push || depart || finish |-> advance)
  else $error("record queue moved without an advance");

  frames_at_least_minimum :
  assert property (push && pushed_before_q |-> advances_q - last_push_q >= MIN_FRAME)
  else $error("first slots %0d advances apart", $sampled(advances_q - last_push_q));

  depart_after_exit_latency :
  assert property (depart |-> front_valid && advances_q - front.pushed_at == DEPART_DELAY)
  else
    $error(
        "first slot departed %0d advances after entering", $sampled(advances_q - front.pushed_at)
    );

  // The last slot has index MIN_FRAME - 1 or more and enters before the next first slot, and the
  // last write-back follows it by FINISH_DELAY advances
  finish_after_minimum_frame :
  assert property (finish |-> finish_front_valid
      && advances_q - finish_front.pushed_at >= MIN_FRAME - 1 + FINISH_DELAY)
  else
    $error(
        "frame finished %0d advances after its first slot",
        $sampled(
            advances_q - finish_front.pushed_at
        )
    );

  finish_before_next_frame :
  assert property (advance && successor_valid
      && advances_q - successor_pushed_at >= FINISH_DELAY - 1 |-> finish)
  else
    $error(
        "frame not finished %0d advances after the next first slot",
        $sampled(
            advances_q - successor_pushed_at
        )
    );

  // Order, reuse and room
  departs_in_order :
  assert property (depart |-> front_valid && departing == front.entry && departing_tag == front.tag)
  else
    $error("record %0d departed, expected record %0d", $sampled(departing), $sampled(front.entry));

  finish_marks_own_entry :
  assert property (finish |-> finish_front_valid && finishing == finish_front.entry)
  else
    $error(
        "finish marked record %0d, expected record %0d",
        $sampled(
            finishing
        ),
        $sampled(
            finish_front.entry
        )
    );

  not_reused_while_live :
  assert property (push |-> !live_q[next_free])
  else $error("record %0d reused before it departed and its frame finished", $sampled(next_free));

  no_overflow :
  assert property (push |-> !held[next_free] || (free && oldest == next_free))
  else $error("frame record queue overflow");

endmodule
