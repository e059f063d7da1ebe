// LLR lane of the bonded block: deskew FIFO, length FIFO and framer
module hv_bond_llr_lane
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_stream_if.sink      llr,
    hv_bond_length_if.lane length,
    hv_stream_if.source    framed,
    hv_bond_flag_if.lane   flags
);

  localparam int unsigned DESKEW_COUNT_W = $clog2(DESKEW_DEPTH + 1);
  localparam int unsigned LENGTH_COUNT_W = $clog2(LENGTH_FIFO_DEPTH + 1);

  typedef struct packed {
    logic last;
    logic [LLR_SLOT_W-1:0] data;
  } lane_slot_t;

  typedef struct packed {
    logic in_range;
    logic [FRAME_LEN_W-1:0] length;
  } pair_length_t;

  // Deskew FIFO. tready comes from the registered count, so it never waits on the framer.
  lane_slot_t arriving;
  lane_slot_t head;
  logic accept;
  logic deskew_full;
  logic deskew_empty;
  logic slot_pop;
  logic [DESKEW_COUNT_W-1:0] unused_deskew_count;

  assign llr.tready = !deskew_full && rst_n;
  assign accept = llr.tvalid && llr.tready;
  assign arriving.last = llr.tlast;
  assign arriving.data = llr.tdata;

  hv_fifo #(
      .WIDTH($bits(lane_slot_t)),
      .DEPTH(DESKEW_DEPTH)
  ) deskew (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept),
      .push_data(arriving),
      .pop      (slot_pop),
      .pop_data (head),
      .full     (deskew_full),
      .empty    (deskew_empty),
      .count    (unused_deskew_count)
  );

  // Length FIFO, with the range check made on the way in
  pair_length_t pushed;
  pair_length_t next_pair;
  logic length_full;
  logic length_empty;
  logic length_pop;
  logic [LENGTH_COUNT_W-1:0] unused_length_count;

  assign pushed.in_range = length.length >= FRAME_LEN_W'(MIN_FRAME)
      && length.length <= FRAME_LEN_W'(MAX_FRAME);
  assign pushed.length = length.length;
  assign length.room = !length_full;

  hv_fifo #(
      .WIDTH($bits(pair_length_t)),
      .DEPTH(LENGTH_FIFO_DEPTH)
  ) lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (length.push),
      .push_data(pushed),
      .pop      (length_pop),
      .pop_data (next_pair),
      .full     (length_full),
      .empty    (length_empty),
      .count    (unused_length_count)
  );

  hv_bond_framer framer (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_valid     (!deskew_empty),
      .slot_data      (head.data),
      .slot_last      (head.last),
      .slot_pop       (slot_pop),
      .length_valid   (!length_empty),
      .length         (next_pair.length),
      .length_in_range(next_pair.in_range),
      .length_pop     (length_pop),
      .framed         (framed),
      .flags          (flags)
  );

  logic unused_tuser;
  assign unused_tuser = ^llr.tuser;

endmodule
