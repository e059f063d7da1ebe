// Assertions bound to hv_bond_llr_lane
module hv_bond_llr_lane_checker
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  llr_tvalid,
    input logic                  llr_tready,
    input logic [LLR_SLOT_W-1:0] llr_tdata,
    input logic                  llr_tlast,

    input logic deskew_full,

    input logic length_push,
    input logic length_room
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // LLR stream
  llr_source_holds :
  assert property (llr_tvalid && !llr_tready |=> llr_tvalid && $stable({llr_tdata, llr_tlast}))
  else $error("LLR source changed a slot before its transfer");

  llr_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !llr_tready)
  else $error("llr_tready high during reset");

  // Deskew and length FIFOs
  llr_ready_has_room :
  assert property (llr_tready |-> !deskew_full)
  else $error("LLR slot accepted into a full deskew FIFO");

  llr_ready_from_room :
  assert property (!deskew_full |-> llr_tready)
  else $error("deskew FIFO has room but llr_tready is low");

  length_push_has_room :
  assert property (length_push |-> length_room)
  else $error("length pushed into a full length FIFO");

endmodule
