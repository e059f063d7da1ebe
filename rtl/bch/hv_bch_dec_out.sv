// Output stage of the BCH decoder. Each word from Chien search has its mask applied and goes into a
// small FIFO ahead of msg_out, except the last information word of a codeword, which waits here
// until the parity word brings the outcome and then goes in with tlast, and the parity word, which
// is dropped. The buffer reads a word only while credit.room says every word already read fits.
module hv_bch_dec_out
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hv_bch_mask_if.dec_out masks,
    hv_bch_credit_if.dec_out credit,
    hv_stream_if.source msg_out,

    hv_bch_event_if.dec_out events,
    output logic busy
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ENTRY_W = WORD_W + 1 + USER_W;

  typedef struct packed {
    logic last;
    outcome_t user;
    word_t data;
  } entry_t;

  word_t corrected;
  word_t held_q;

  logic push;
  entry_t push_entry;
  logic pop;
  entry_t pop_entry;
  logic fifo_full;
  logic fifo_empty;
  logic [CREDIT_W-1:0] fifo_count;
  logic out_in_ready;
  entry_t out_entry;

  logic dropped;
  logic [CREDIT_W-1:0] outstanding_q;
  logic [CREDIT_W-1:0] outstanding_d;
  logic room_q;

  // Correction
  assign corrected = masks.data ^ masks.mask;

  // Last information word, held for the outcome
  always_ff @(posedge clk) begin
    if (masks.valid && masks.last_info) held_q <= corrected;
  end

  always_comb begin
    push_entry = '0;
    push_entry.data = corrected;
    if (masks.last) begin
      push_entry.last = 1'b1;
      push_entry.user = masks.outcome;
      push_entry.data = held_q;
    end
  end

  assign push = masks.valid && !masks.last_info;
  assign dropped = masks.valid && masks.last;

  // Output FIFO and register slice
  hv_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .pop      (pop),
      .pop_data (pop_entry),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign pop = !fifo_empty && out_in_ready;

  hv_skid_buf #(
      .WIDTH(ENTRY_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (!fifo_empty),
      .in_ready (out_in_ready),
      .in_data  (pop_entry),
      .out_valid(msg_out.tvalid),
      .out_ready(msg_out.tready),
      .out_data (out_entry)
  );

  assign msg_out.tdata = out_entry.data;
  assign msg_out.tlast = out_entry.last;
  assign msg_out.tuser = out_entry.user;

  // Credits: a word counts from its read until it leaves the FIFO or is dropped. The held word
  // keeps its credit until it leaves the FIFO with tlast.
  assign outstanding_d = outstanding_q + CREDIT_W'(credit.take) - CREDIT_W'(pop) -
      CREDIT_W'(dropped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      room_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      room_q <= outstanding_d < CREDIT_W'(OUT_DEPTH);
    end
  end

  assign credit.room = rst_n && room_q;

  logic unused_fifo;
  assign unused_fifo = ^{fifo_full, fifo_count};

  // Events
  assign events.codeword_sent = msg_out.tvalid && msg_out.tready && msg_out.tlast;
  assign events.outcome = msg_out.tuser;

  assign busy = outstanding_q != '0 || msg_out.tvalid;

endmodule
