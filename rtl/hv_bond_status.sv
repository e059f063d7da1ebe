// Framing flags of both lanes, merged into dec_out_tuser on each pair's last beat.
// Each lane's flags wait in a flag FIFO in pair order, and every tlast transfer on dec_out pops one
// entry per lane. The flags are ORed into TLAST_EARLY and TLAST_MISSING of the lane's status unless
// the beat is an error frame (DESC_INVALID), and the written flags go to the shell registers.
module hv_bond_status
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_bond_flag_if.status lane0_flags,
    hv_bond_flag_if.status lane1_flags,

    input  logic                                       dec_out_tvalid,
    input  logic                                       dec_out_tready,
    input  logic                                       dec_out_tlast,
    input  logic [          LANES-1:0][DEC_USER_W-1:0] lane_tuser,
    output logic [BOND_DEC_USER_W-1:0]                 dec_out_tuser,

    hv_bond_event_if.status events
);

  localparam int unsigned FLAG_COUNT_W = $clog2(FLAG_FIFO_DEPTH + 1);

  // Lanes as arrays
  logic [LANES-1:0] push;
  lane_flags_t [LANES-1:0] pushed;
  logic [LANES-1:0] room;

  assign push[0] = lane0_flags.push;
  assign push[1] = lane1_flags.push;
  assign pushed[0] = lane0_flags.flags;
  assign pushed[1] = lane1_flags.flags;
  assign lane0_flags.room = room[0];
  assign lane1_flags.room = room[1];

  logic last_beat;
  logic last_transfer;

  assign last_beat = dec_out_tvalid && dec_out_tlast;
  assign last_transfer = last_beat && dec_out_tready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic full;
    logic empty;
    logic pop;
    logic store;
    lane_flags_t head;
    lane_flags_t merged;
    logic [FLAG_COUNT_W-1:0] unused_count;

    // An error frame leaves the instances without waiting for its slots, so its tlast can come
    // before the framer has pushed the pair's flags. We then owe the FIFO that pair and drop its
    // push, which is harmless because an error frame's flags are dropped anyway. Several error
    // frames can leave ahead of a lane that lags, so the owed pairs are counted.
    logic [FLAG_COUNT_W-1:0] owed_count_q;
    logic owed_q;
    logic owe;
    logic settle;

    assign owed_q = owed_count_q != '0;
    assign owe    = last_transfer && empty;
    assign settle = push[lane] && (owed_q || owe);
    assign store  = push[lane] && !owed_q && !owe;
    assign pop    = last_transfer && !empty;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_count_q <= '0;
      end else begin
        owed_count_q <= owed_count_q + FLAG_COUNT_W'(owe) - FLAG_COUNT_W'(settle);
      end
    end

    hv_fifo #(
        .WIDTH($bits(lane_flags_t)),
        .DEPTH(FLAG_FIFO_DEPTH)
    ) flag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (store),
        .push_data(pushed[lane]),
        .pop      (pop),
        .pop_data (head),
        .full     (full),
        .empty    (empty),
        .count    (unused_count)
    );

    assign room[lane] = !full;

    // Flags written on the pair's last beat
    assign merged = (last_beat && !empty && !lane_tuser[lane][STATUS_DESC_INVALID_BIT]) ? head : '0;

    logic [DEC_USER_W-1:0] merged_status;

    always_comb begin
      merged_status = lane_tuser[lane];
      merged_status[STATUS_TLAST_EARLY_BIT] |= merged.early;
      merged_status[STATUS_TLAST_MISSING_BIT] |= merged.missing;
    end

    assign dec_out_tuser[lane*DEC_USER_W+:DEC_USER_W] = merged_status;

    assign events.written[lane] = dec_out_tready ? merged : '0;
  end

endmodule
