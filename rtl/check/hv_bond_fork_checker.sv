// Assertions on one fork of the bonded block, bound from hv_fec_bond
module hv_bond_fork_checker
  import hv_bond_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_tvalid,
    input logic             in_tready,
    input logic             room,
    input logic [LANES-1:0] lane_tready,
    input logic [LANES-1:0] lane_tvalid,
    input logic             transfer,
    input logic             fault
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic [LANES-1:0] lane_transfer;

  assign lane_transfer = lane_tvalid & lane_tready;

  controls_known :
  assert property (!$isunknown(
      {in_tvalid, in_tready, room, lane_tready, lane_tvalid, transfer, fault}
  ))
  else $error("unknown fork control");

  // Lockstep
  same_tvalid :
  assert property (!fault && lane_tready[0] == lane_tready[1] |-> lane_tvalid[0] == lane_tvalid[1])
  else $error("instances offered different tvalid while in lockstep");

  split_tvalid_faults :
  assert property (lane_tvalid[0] != lane_tvalid[1] |=> fault)
  else $error("instances offered different tvalid and no lockstep fault followed");

  // Transfers
  transfer_reaches_lane0 :
  assert property (transfer == lane_transfer[0])
  else $error("fork transfer and lane 0's transfer disagree");

  transfer_reaches_both :
  assert property (!fault |-> transfer == lane_transfer[1])
  else $error("fork transfer and lane 1's transfer disagree in lockstep");

  room_holds_back :
  assert property (!room |-> !in_tready && lane_tvalid == '0)
  else $error("fork offered an item without room");

  after_fault_follows_lane0 :
  assert property (fault |-> in_tready == (room && lane_tready[0]))
  else $error("fork does not follow lane 0 after a lockstep fault");

endmodule
