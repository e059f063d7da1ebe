// Flat-port wrapper around hv_encoder for a lint run of the encoder alone
module enc_lint_top
  import hv_pkg::*;
(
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

    output logic                         table_request,
    output logic     [$clog2(BANKS)-1:0] table_bank,
    output logic     [    PROFILE_W-1:0] table_profile,
    input  logic                         table_response_valid,
    input  logic                         table_enabled,
    input  profile_t                     table_compiled,

    input  logic [$clog2(BANKS)-1:0] bank_active,
    output logic [        BANKS-1:0] bank_in_use,

    output event_t               events,
    output logic   [COUNT_W-1:0] corrected_ones,
    output logic   [COUNT_W-1:0] corrected_zeros
);

  hv_table_if profiles ();
  hv_bank_if bank ();
  hv_event_if encoder_events ();

  assign table_request = profiles.request;
  assign table_bank = profiles.bank;
  assign table_profile = profiles.profile;
  assign profiles.response_valid = table_response_valid;
  assign profiles.enabled = table_enabled;
  assign profiles.compiled = table_compiled;

  assign bank.active = bank_active;
  assign bank_in_use = bank.in_use;

  assign events = encoder_events.events;
  assign corrected_ones = encoder_events.corrected_ones;
  assign corrected_zeros = encoder_events.corrected_zeros;

  hv_encoder #(
      .SHORTENING_EN(1'b1)
  ) encoder (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_desc_tvalid(enc_desc_tvalid),
      .enc_desc_tready(enc_desc_tready),
      .enc_desc_tdata (enc_desc_tdata),
      .enc_in_tvalid  (enc_in_tvalid),
      .enc_in_tready  (enc_in_tready),
      .enc_in_tdata   (enc_in_tdata),
      .enc_in_tlast   (enc_in_tlast),
      .enc_out_tvalid (enc_out_tvalid),
      .enc_out_tready (enc_out_tready),
      .enc_out_tdata  (enc_out_tdata),
      .enc_out_tlast  (enc_out_tlast),
      .enc_out_tuser  (enc_out_tuser),
      .profiles       (profiles),
      .bank           (bank),
      .events         (encoder_events)
  );

endmodule
