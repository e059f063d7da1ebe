// Assertions bound to hv_bond_status
module hv_bond_status_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0] push,
    input logic [LANES-1:0] room,
    input logic [LANES-1:0] empty,
    input logic [LANES-1:0] owed,

    input logic                                              dec_out_tvalid,
    input logic                                              dec_out_tready,
    input logic                                              dec_out_tlast,
    input logic        [          LANES-1:0][DEC_USER_W-1:0] lane_tuser,
    input logic        [BOND_DEC_USER_W-1:0]                 dec_out_tuser,
    input lane_flags_t [          LANES-1:0]                 written
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam logic [DEC_USER_W-1:0] FLAG_BITS = DEC_USER_W'(1) << STATUS_TLAST_EARLY_BIT
      | DEC_USER_W'(1) << STATUS_TLAST_MISSING_BIT;

  logic last_beat;
  logic last_transfer;

  assign last_beat = dec_out_tvalid && dec_out_tlast;
  assign last_transfer = last_beat && dec_out_tready;

  // A beat without tvalid may carry unknown data
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [DEC_USER_W-1:0] merged;
    logic [DEC_USER_W-1:0] added;

    assign merged = dec_out_tuser[lane*DEC_USER_W+:DEC_USER_W];
    assign added  = merged & ~lane_tuser[lane];

    flags_push_has_room :
    assert property (push[lane] |-> room[lane])
    else $error("lane %0d flags pushed into a full flag FIFO", lane);

    tuser_keeps_status :
    assert property (dec_out_tvalid |-> (merged & ~FLAG_BITS) == (lane_tuser[lane] & ~FLAG_BITS)
        && (merged & lane_tuser[lane]) == lane_tuser[lane])
    else $error("lane %0d status changed outside the framing flags", lane);

    flags_only_on_last_beat :
    assert property (dec_out_tvalid && !dec_out_tlast |-> added == '0)
    else $error("lane %0d framing flags on a beat without tlast", lane);

    flags_not_on_error_frame :
    assert property (last_beat && lane_tuser[lane][STATUS_DESC_INVALID_BIT] |-> added == '0)
    else $error("lane %0d framing flags written into an error frame", lane);

    written_on_last_transfer :
    assert property (written[lane] != '0 |-> last_transfer
        && !lane_tuser[lane][STATUS_DESC_INVALID_BIT])
    else $error("lane %0d flags written outside a pair's last transfer", lane);

    written_in_tuser :
    assert property (last_transfer |->
        merged[STATUS_TLAST_EARLY_BIT] == (lane_tuser[lane][STATUS_TLAST_EARLY_BIT]
        || written[lane].early) && merged[STATUS_TLAST_MISSING_BIT]
        == (lane_tuser[lane][STATUS_TLAST_MISSING_BIT] || written[lane].missing))
    else $error("lane %0d written flags differ from its status", lane);

    // A pair's flags are owed only while none are stored, and the owed push is the next one
    owed_only_when_empty :
    assert property (owed[lane] |-> empty[lane])
    else $error("lane %0d owes a pair's flags with flags stored", lane);

    owed_cleared_by_push :
    assert property (owed[lane] && push[lane] |=> empty[lane])
    else $error("lane %0d owed push was stored", lane);
  end

endmodule
