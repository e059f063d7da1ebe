// Occupancy of every stage's frame record queue
module tb_record_cover
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RECORD_QUEUE-1:0] held
);
  // A record lives max(N + 8, W) advances, so frames of 32 slots back to back overlap this often
  localparam int unsigned MOST_RECORDS = (WINDOW + MIN_FRAME - 1) / MIN_FRAME;

  most_records_held :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(held) >= MOST_RECORDS);
endmodule

bind hv_record_queue tb_record_cover record_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .held (held)
);
