// Stage gating cover points of every stage, and the switching of its datapath registers
module tb_gate_watch
  import hv_pkg::*;
  import hv_stage_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // Input registers of the rows, v2c and update registers, restored posteriors, new records
    input logic [ROWS*SLOT_SYMBOLS*(3*POST_W+2*MSG_W)+$bits(check_record_t)-1:0] datapath,

    // Record places
    input logic push,
    input logic push_skip,
    input logic arriving_hit,
    input logic [RECORD_QUEUE-1:0] queue_hit,
    input record_index_t newest,
    input logic depart,
    input record_index_t departing,
    input mark_t settled,
    input logic newest_gate
);

  localparam int unsigned POINTS = 5;
  localparam string NAMES[POINTS] = '{
      "gate_stage_settled",
      "gate_stage_skipped",
      "gate_mark_on_arrival",
      "gate_mark_advance_before_start",
      "gate_mark_advance_after_start"
  };

  // Switching with +switching, counted in the cycle after each advance and split by the GATE of
  // the stage's newest frame. The stage is a hierarchical block of its own in the top-level model,
  // which the test cannot reach by name, so each count also goes to the testbench's C++ side.
  import "DPI-C" function void tb_switching_add(
    input int gate,
    input longint unsigned bits
  );

  bit counting;
  longint unsigned switching[2];
  logic [$bits(datapath)-1:0] previous;
  logic advanced;
  logic advanced_gate;

  initial counting = $test$plusargs("switching");

  // A reset clears the counts, so they cover the run after the last reset
  always_ff @(posedge clk) begin : count_switching
    longint unsigned toggled;
    previous <= datapath;
    advanced <= rst_n && advance;
    advanced_gate <= newest_gate;
    if (!rst_n) begin
      switching <= '{default: 0};
    end else if (counting && advanced) begin
      toggled = longint'($countones(datapath ^ previous));
      switching[advanced_gate] <= switching[advanced_gate] + toggled;
      tb_switching_add(int'(advanced_gate), toggled);
    end
  end

  final begin
    if (counting) begin
      $display("stage switching %m: %0d toggled datapath register bits with GATE set, %0d clear",
               switching[1], switching[0]);
    end
  end

  // A record pushed in the previous advance
  logic pushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= 1'b0;
    end else if (advance) begin
      pushed <= push;
    end
  end

  // The mark that reaches a departing record makes it arrive marked in the next stage one
  // advance later
  logic [POINTS-1:0] hit;
  logic [POINTS-1:0] reported;

  always_comb begin
    hit[0] = advance && settled.valid;
    hit[1] = push && push_skip;
    hit[2] = push && arriving_hit;
    hit[3] = depart && queue_hit[departing];
    hit[4] = advance && pushed && queue_hit[newest];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= '0;
    end else begin
      for (int point = 0; point < POINTS; point++) begin
        if (hit[point] && !reported[point]) begin
          reported[point] <= 1'b1;
          $display("cover %s 1", NAMES[point]);
        end
      end
    end
  end

endmodule

// A stage netlist keeps the module's name but none of the signals watched here
`ifndef HV_NETLIST
bind hv_stage tb_gate_watch gate_watch (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .datapath({
      g_row[0].rotated_q,
      g_row[0].c2v_old_q,
      g_row[0].vn_update.v2c,
      g_row[0].vn_update.updated,
      g_row[1].rotated_q,
      g_row[1].c2v_old_q,
      g_row[1].vn_update.v2c,
      g_row[1].vn_update.updated,
      g_row[2].rotated_q,
      g_row[2].c2v_old_q,
      g_row[2].vn_update.v2c,
      g_row[2].vn_update.updated,
      restored,
      new_check
    }),
    .push(record_push),
    .push_skip(push_skip),
    .arriving_hit(record_queue.arriving_hit),
    .queue_hit(record_queue.hit),
    .newest(newest),
    .depart(record_depart),
    .departing(record_queue.departing),
    .settled(settled),
    .newest_gate(records[newest].profile.gate)
);
`endif
