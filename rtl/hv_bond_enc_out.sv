// Coded-slot FIFO between one instance's encoder and its enc_out port.
// Both instances take coded slots only while both lanes' FIFOs have room (take), so the encoders
// stay in lockstep while each lane's mapper stalls on its own. A stall of up to ENC_OUT_SLACK
// cycles fills this FIFO without reaching the other lane. Room comes from the registered count, so
// it does not depend on this cycle's pop.
module hv_bond_enc_out
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_stream_if.sink coded,
    input logic take,
    output logic room,

    hv_stream_if.source port
);

  localparam int unsigned FIFO_COUNT_W = $clog2(ENC_OUT_DEPTH + 1);

  typedef struct packed {
    logic [ENC_USER_W-1:0]   tag;
    logic                    last;
    logic [SLOT_SYMBOLS-1:0] symbols;
  } coded_slot_t;

  // Instance side
  logic push;
  coded_slot_t push_slot;

  assign coded.tready = take;
  assign push = coded.tvalid && take;
  assign push_slot = '{tag: coded.tuser, last: coded.tlast, symbols: coded.tdata};

  // Slot FIFO
  logic pop;
  coded_slot_t head;
  logic full;
  logic empty;
  logic [FIFO_COUNT_W-1:0] unused_count;

  hv_fifo #(
      .WIDTH($bits(coded_slot_t)),
      .DEPTH(ENC_OUT_DEPTH)
  ) slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_slot),
      .pop      (pop),
      .pop_data (head),
      .full     (full),
      .empty    (empty),
      .count    (unused_count)
  );

  assign room = !full;

  // Port side
  assign port.tvalid = rst_n && !empty;
  assign port.tdata = head.symbols;
  assign port.tlast = port.tvalid && head.last;
  assign port.tuser = head.tag;
  assign pop = port.tvalid && port.tready;

endmodule
