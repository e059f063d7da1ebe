// BCH outer codec, t = 8 over GF(2^16), for the information streams of the FEC. The encoder appends
// one 128-bit parity word to each message. The decoder writes each received codeword into a
// fixed-delay buffer while its syndromes are taken and its error locator is solved, and reads it
// back through Chien search, which flips the bits at the roots it finds.
module hv_bch_top
  import hv_pkg::APB_ADDR_W;
  import hv_pkg::APB_DATA_W;
  import hv_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Encoder
    input  logic              msg_in_tvalid,
    output logic              msg_in_tready,
    input  logic [WORD_W-1:0] msg_in_tdata,
    input  logic              msg_in_tlast,

    output logic              cw_out_tvalid,
    input  logic              cw_out_tready,
    output logic [WORD_W-1:0] cw_out_tdata,
    output logic              cw_out_tlast,

    // Decoder
    input  logic              cw_in_tvalid,
    output logic              cw_in_tready,
    input  logic [WORD_W-1:0] cw_in_tdata,
    input  logic              cw_in_tlast,

    output logic              msg_out_tvalid,
    input  logic              msg_out_tready,
    output logic [WORD_W-1:0] msg_out_tdata,
    output logic              msg_out_tlast,
    output logic [USER_W-1:0] msg_out_tuser,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) msg_in ();
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) cw_out ();
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(1)
  ) cw_in ();
  hv_stream_if #(
      .DATA_W(WORD_W),
      .USER_W(USER_W)
  ) msg_out ();
  hv_apb_if apb ();

  hv_bch_event_if events ();
  hv_bch_word_if words ();
  hv_bch_syndrome_if syndromes ();
  hv_bch_syndrome_if queued_syndromes ();
  hv_bch_locator_if locators ();
  hv_bch_locator_if queued_locators ();
  hv_bch_search_if search ();
  hv_bch_mask_if masks ();
  hv_bch_credit_if credit ();

  logic syndrome_busy;
  logic buffer_busy;
  logic keq_busy;
  logic chien_busy;
  logic dec_out_busy;
  logic syndrome_queue_full;
  logic syndrome_queue_empty;
  logic [$clog2(SYNDROME_QUEUE_DEPTH+1)-1:0] syndrome_queue_count;
  logic locator_queue_full;
  logic locator_queue_empty;
  logic [$clog2(LOCATOR_QUEUE_DEPTH+1)-1:0] locator_queue_count;

  // Ports
  assign msg_in.tvalid = msg_in_tvalid;
  assign msg_in.tdata = msg_in_tdata;
  assign msg_in.tlast = msg_in_tlast;
  assign msg_in.tuser = '0;
  assign msg_in_tready = msg_in.tready;

  assign cw_out_tvalid = cw_out.tvalid;
  assign cw_out_tdata = cw_out.tdata;
  assign cw_out_tlast = cw_out.tlast;
  assign cw_out.tready = cw_out_tready;

  assign cw_in.tvalid = cw_in_tvalid;
  assign cw_in.tdata = cw_in_tdata;
  assign cw_in.tlast = cw_in_tlast;
  assign cw_in.tuser = '0;
  assign cw_in_tready = cw_in.tready;

  assign msg_out_tvalid = msg_out.tvalid;
  assign msg_out_tdata = msg_out.tdata;
  assign msg_out_tlast = msg_out.tlast;
  assign msg_out_tuser = msg_out.tuser;
  assign msg_out.tready = msg_out_tready;

  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // Encoder
  hv_bch_enc u_enc (
      .clk   (clk),
      .rst_n (rst_n),
      .msg_in(msg_in),
      .cw_out(cw_out),
      .events(events)
  );

  logic unused_cw_out_user;
  assign unused_cw_out_user = ^cw_out.tuser;

  // Decoder input and syndromes
  hv_bch_syndrome u_syndrome (
      .clk      (clk),
      .rst_n    (rst_n),
      .cw_in    (cw_in),
      .words    (words),
      .syndromes(syndromes),
      .events   (events),
      .busy     (syndrome_busy)
  );

  hv_fifo #(
      .WIDTH($bits(syndrome_record_t)),
      .DEPTH(SYNDROME_QUEUE_DEPTH)
  ) u_syndrome_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (syndromes.valid && syndromes.ready),
      .push_data(syndromes.record),
      .pop      (queued_syndromes.valid && queued_syndromes.ready),
      .pop_data (queued_syndromes.record),
      .full     (syndrome_queue_full),
      .empty    (syndrome_queue_empty),
      .count    (syndrome_queue_count)
  );

  assign syndromes.ready = !syndrome_queue_full;
  assign queued_syndromes.valid = !syndrome_queue_empty;

  // Key equation
  hv_bch_keq u_keq (
      .clk      (clk),
      .rst_n    (rst_n),
      .syndromes(queued_syndromes),
      .locators (locators),
      .busy     (keq_busy)
  );

  hv_fifo #(
      .WIDTH($bits(locator_record_t)),
      .DEPTH(LOCATOR_QUEUE_DEPTH)
  ) u_locator_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (locators.valid && locators.ready),
      .push_data(locators.record),
      .pop      (queued_locators.valid && queued_locators.ready),
      .pop_data (queued_locators.record),
      .full     (locator_queue_full),
      .empty    (locator_queue_empty),
      .count    (locator_queue_count)
  );

  assign locators.ready = !locator_queue_full;
  assign queued_locators.valid = !locator_queue_empty;

  // Fixed delay
  hv_bch_buffer u_buffer (
      .clk   (clk),
      .rst_n (rst_n),
      .words (words),
      .search(search),
      .credit(credit),
      .busy  (buffer_busy)
  );

  // Chien search and output
  hv_bch_chien u_chien (
      .clk     (clk),
      .rst_n   (rst_n),
      .locators(queued_locators),
      .search  (search),
      .masks   (masks),
      .busy    (chien_busy)
  );

  hv_bch_dec_out u_dec_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .masks  (masks),
      .credit (credit),
      .msg_out(msg_out),
      .events (events),
      .busy   (dec_out_busy)
  );

  logic unused_queue_counts;
  assign unused_queue_counts = ^{syndrome_queue_count, locator_queue_count};

  assign events.dec_active = syndrome_busy || !syndrome_queue_empty || keq_busy ||
      !locator_queue_empty || buffer_busy || chien_busy || dec_out_busy;

  // Registers
  hv_bch_regs u_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb),
      .events(events),
      .irq   (irq)
  );

endmodule
