// Join of the two framed lanes into one slot pair for the instances
module hv_bond_join
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_stream_if.sink lane0,
    hv_stream_if.sink lane1,

    input logic fault,

    output logic                  llr_tvalid,
    output logic [LLR_SLOT_W-1:0] llr0_tdata,
    output logic [LLR_SLOT_W-1:0] llr1_tdata,
    output logic                  llr_tlast,
    input  logic [     LANES-1:0] llr_tready
);

  // A pair passes when both framers hold a slot and both instances are ready. After a fault we
  // follow lane 0's instance alone.
  logic pass;

  always_comb begin
    llr_tvalid = 1'b0;
    pass = 1'b0;
    if (rst_n && lane0.tvalid && lane1.tvalid) begin
      llr_tvalid = 1'b1;
      pass = llr_tready[0] && (llr_tready[1] || fault);
    end
  end

  assign lane0.tready = pass;
  assign lane1.tready = pass;

  // Both framers end the pair on the same slot, so lane 0's tlast stands for both
  assign llr0_tdata = lane0.tdata;
  assign llr1_tdata = lane1.tdata;
  assign llr_tlast = llr_tvalid && lane0.tlast;

  logic unused_inputs;
  assign unused_inputs = ^{clk, lane1.tlast, lane0.tuser, lane1.tuser};

endmodule
