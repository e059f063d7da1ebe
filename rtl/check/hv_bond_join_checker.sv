// Assertions bound to hv_bond_join
module hv_bond_join_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic lane0_tvalid,
    input logic lane0_tready,
    input logic lane0_tlast,
    input logic lane1_tvalid,
    input logic lane1_tready,
    input logic lane1_tlast,

    input logic fault,

    input logic                  llr_tvalid,
    input logic [LLR_SLOT_W-1:0] llr0_tdata,
    input logic [LLR_SLOT_W-1:0] llr1_tdata,
    input logic                  llr_tlast,
    input logic [     LANES-1:0] llr_tready
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic pass;
  logic instances_ready;

  assign pass = lane0_tready;
  assign instances_ready = llr_tready[0] && (llr_tready[1] || fault);

  // Pairs
  lanes_pass_together :
  assert property (lane0_tready == lane1_tready)
  else $error("one framed lane passed without the other");

  pass_needs_both :
  assert property (pass |-> lane0_tvalid && lane1_tvalid && instances_ready)
  else $error("slot pair passed without both slots or without the instances ready");

  pass_when_ready :
  assert property (lane0_tvalid && lane1_tvalid && instances_ready |-> pass)
  else $error("slot pair held with both slots and the instances ready");

  pairs_equal_tlast :
  assert property (lane0_tvalid && lane1_tvalid |-> lane0_tlast == lane1_tlast)
  else $error("framed lanes disagree on tlast");

  // Instance side
  llr_valid_with_both :
  assert property (llr_tvalid == (lane0_tvalid && lane1_tvalid))
  else $error("llr_tvalid does not follow the framed lanes");

  llr_holds :
  assert property (llr_tvalid && !pass |=> llr_tvalid && $stable(
      {llr0_tdata, llr1_tdata, llr_tlast}
  ))
  else $error("slot pair changed before its transfer");

  llr_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !llr_tvalid && !pass)
  else $error("slot pair offered or passed during reset");

  llr_last_with_valid :
  assert property (disable iff (1'b0) llr_tlast |-> llr_tvalid)
  else $error("llr_tlast without llr_tvalid");

endmodule
