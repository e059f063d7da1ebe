// Convolutional encoder: descriptors and information packets in, one coded slot per cycle out.
// Descriptors become frame records ahead of launch, the gearbox cuts each frame's information
// into slots, and the parity pipeline adds the three parity columns from the slot and its history.
// A slot is valid on enc_out four cycles after the beat that completes its information: one cycle
// each in the accumulator, the tap step, the fold step and the output register.
module hv_encoder
  import hv_pkg::*;
  import hv_enc_pkg::*;
#(
    parameter bit SHORTENING_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic              enc_desc_tvalid,
    output logic              enc_desc_tready,
    input  logic [DESC_W-1:0] enc_desc_tdata,

    input  logic              enc_in_tvalid,
    output logic              enc_in_tready,
    input  logic [BEAT_W-1:0] enc_in_tdata,
    input  logic              enc_in_tlast,

    output logic                    enc_out_tvalid,
    input  logic                    enc_out_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out_tdata,
    output logic                    enc_out_tlast,
    output logic [  ENC_USER_W-1:0] enc_out_tuser,

    hv_table_if.requester profiles,
    hv_bank_if.owner bank,
    hv_event_if.source events
);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic last;
    logic [SLOT_SYMBOLS-1:0] symbols;
  } coded_slot_t;

  // Descriptors to records
  logic record_valid;
  enc_record_t record;
  logic record_pop;

  hv_enc_desc #(
      .SHORTENING_EN(SHORTENING_EN)
  ) desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .desc_tvalid (enc_desc_tvalid),
      .desc_tready (enc_desc_tready),
      .desc_tdata  (enc_desc_tdata),
      .profiles    (profiles),
      .bank        (bank),
      .record_valid(record_valid),
      .record      (record),
      .record_pop  (record_pop)
  );

  // Packets to slot information
  logic slot_valid;
  logic slot_ready;
  logic [SLOT_SYMBOLS-1:0] slot_info;
  logic [SLOT_INDEX_W-1:0] slot_index;
  logic slot_last;
  logic [TAG_W-1:0] slot_tag;
  enc_code_t slot_code;
  logic desc_invalid;
  logic tlast_early;
  logic tlast_missing;

  hv_enc_gearbox gearbox (
      .clk          (clk),
      .rst_n        (rst_n),
      .record_valid (record_valid),
      .record       (record),
      .record_pop   (record_pop),
      .in_valid     (enc_in_tvalid),
      .in_ready     (enc_in_tready),
      .in_data      (enc_in_tdata),
      .in_last      (enc_in_tlast),
      .slot_valid   (slot_valid),
      .slot_ready   (slot_ready),
      .slot_info    (slot_info),
      .slot_index   (slot_index),
      .slot_last    (slot_last),
      .slot_tag     (slot_tag),
      .slot_code    (slot_code),
      .desc_invalid (desc_invalid),
      .tlast_early  (tlast_early),
      .tlast_missing(tlast_missing)
  );

  // Parity columns
  logic coded_valid;
  logic coded_ready;
  coded_slot_t coded;

  hv_enc_parity parity (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_valid (slot_valid),
      .slot_ready (slot_ready),
      .slot_info  (slot_info),
      .slot_index (slot_index),
      .slot_last  (slot_last),
      .slot_tag   (slot_tag),
      .slot_code  (slot_code),
      .coded_valid(coded_valid),
      .coded_ready(coded_ready),
      .coded_data (coded.symbols),
      .coded_last (coded.last),
      .coded_tag  (coded.tag)
  );

  // Output register
  coded_slot_t out_slot;

  hv_skid_buf #(
      .WIDTH($bits(coded_slot_t))
  ) out_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coded_valid),
      .in_ready (coded_ready),
      .in_data  (coded),
      .out_valid(enc_out_tvalid),
      .out_ready(enc_out_tready),
      .out_data (out_slot)
  );

  // The buffer's data is not reset, so tlast is masked to stay known while no slot is offered
  assign enc_out_tdata = out_slot.symbols;
  assign enc_out_tlast = enc_out_tvalid && out_slot.last;
  assign enc_out_tuser = out_slot.tag;

  // Events
  event_t events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= '0;
      events_q.enc_frame <= enc_out_tvalid && enc_out_tready && enc_out_tlast;
      events_q.enc_desc_invalid <= desc_invalid;
      events_q.enc_tlast_early <= tlast_early;
      events_q.enc_tlast_missing <= tlast_missing;
    end
  end

  assign events.events = events_q;
  assign events.corrected_ones = '0;
  assign events.corrected_zeros = '0;

endmodule
