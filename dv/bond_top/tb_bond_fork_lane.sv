// One hv_bond_fork between a random source and two random instances, checked against the
// specification's transfer rule in lockstep and after a fault
module tb_bond_fork_lane
  import hv_bond_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fault,
    output int unsigned errors,
    output int unsigned transfers,
    output int unsigned fault_transfers
);

  localparam int unsigned VALID_PERCENT = 70;
  localparam int unsigned ROOM_PERCENT = 80;
  localparam int unsigned READY_PERCENT = 60;

  logic in_tvalid;
  logic in_tready;
  logic room;
  logic [LANES-1:0] lane_tready;
  logic [LANES-1:0] lane_tvalid;
  logic transfer;

  hv_bond_fork dut (
      .in_tvalid  (in_tvalid),
      .in_tready  (in_tready),
      .room       (room),
      .lane_tready(lane_tready),
      .lane_tvalid(lane_tvalid),
      .transfer   (transfer),
      .fault      (fault)
  );

  hv_bond_fork_checker fork_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tvalid  (in_tvalid),
      .in_tready  (in_tready),
      .room       (room),
      .lane_tready(lane_tready),
      .lane_tvalid(lane_tvalid),
      .transfer   (transfer),
      .fault      (fault)
  );

  // Source: items numbered from reset, each held until its transfer
  int unsigned item;
  int unsigned lane_item[LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tvalid <= 1'b0;
      item <= 0;
    end else begin
      if (transfer) begin
        item <= item + 1;
      end
      if (!in_tvalid || transfer) begin
        in_tvalid <= $urandom_range(99, 0) < VALID_PERCENT;
      end
    end
  end

  // Instances: in lockstep both show the same tready, after a fault lane 1 does what it likes
  always @(posedge clk) begin
    logic ready;

    ready = $urandom_range(99, 0) < READY_PERCENT;
    room <= $urandom_range(99, 0) < ROOM_PERCENT;
    lane_tready[0] <= ready && rst_n;
    lane_tready[1] <= (fault ? $urandom_range(99, 0) < READY_PERCENT : ready) && rst_n;
  end

  // A transfer needs the source, room and both instances, or lane 0 alone after a fault
  initial begin
    errors = 0;
    transfers = 0;
    fault_transfers = 0;
  end

  always @(negedge clk) begin
    logic expected;

    if (!rst_n) begin
      lane_item = '{default: 0};
    end else begin
      expected = in_tvalid && room && lane_tready[0] && (lane_tready[1] || fault);
      if (transfer !== expected || in_tready !== (room && lane_tready[0] &&
                                                  (lane_tready[1] || fault))) begin
        errors++;
        $display("ERROR %m: transfer %b, in_tready %b with tvalid %b, room %b, tready %b, fault %b",
                 transfer, in_tready, in_tvalid, room, lane_tready, fault);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_tvalid[lane] && lane_tready[lane] && (lane == 0 || !fault)) begin
          if (!transfer || lane_item[lane] != item) begin
            errors++;
            $display("ERROR %m: lane %0d took item %0d outside the fork transfer of item %0d",
                     lane, lane_item[lane], item);
          end
          lane_item[lane]++;
        end
      end
      if (transfer) begin
        if (fault) begin
          fault_transfers++;
        end else begin
          transfers++;
        end
      end
    end
  end

endmodule
