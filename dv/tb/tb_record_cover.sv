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

  // Reported in the log, because Verilator cannot write the coverage of the hierarchical model
  logic reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= 1'b0;
    end else if (!reported && $countones(held) >= MOST_RECORDS) begin
      reported <= 1'b1;
      $display("cover most_records_held 1");
    end
  end

endmodule

bind hv_record_queue tb_record_cover record_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .held (held)
);
