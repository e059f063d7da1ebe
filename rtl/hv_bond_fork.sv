// Fork of one stream to both instances, which take each transfer in the same cycle
module hv_bond_fork
  import hv_bond_pkg::*;
(
    input  logic             in_tvalid,
    output logic             in_tready,
    input  logic             room,
    input  logic [LANES-1:0] lane_tready,
    output logic [LANES-1:0] lane_tvalid,
    output logic             transfer,
    input  logic             fault
);

  // After a lockstep fault lane 1's tready no longer counts
  logic lane1_ready;

  assign lane1_ready = lane_tready[1] || fault;

  // Each lane is offered the item only when the other lane takes it too
  assign lane_tvalid[0] = in_tvalid && room && lane1_ready;
  assign lane_tvalid[1] = in_tvalid && room && lane_tready[0];

  assign in_tready = room && lane_tready[0] && lane1_ready;
  assign transfer = in_tvalid && in_tready;

endmodule
