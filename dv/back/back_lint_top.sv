// Flat-port wrapper around hv_syndrome and hv_egress for a lint run of the decoder back end alone
module back_lint_top
  import hv_pkg::*;
#(
    parameter bit STATS_EN = 1'b1,
    parameter bit SOFT_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic advance_next,
    output logic credit,

    input slot_tag_t       chain_tag,
    input posterior_slot_t chain_posterior,
    input check_record_t   chain_check,
    input logic            chain_record_valid,
    input frame_record_t   chain_record,
    input ecc_flags_t      chain_ecc,

    input logic [SLOT_SYMBOLS-1:0] channel_hard,

    output logic                  dec_out_tvalid,
    input  logic                  dec_out_tready,
    output logic [    BEAT_W-1:0] dec_out_tdata,
    output logic                  dec_out_tlast,
    output logic [DEC_USER_W-1:0] dec_out_tuser,

    output logic                   soft_out_tvalid,
    input  logic                   soft_out_tready,
    output logic [SOFT_BEAT_W-1:0] soft_out_tdata,
    output logic                   soft_out_tlast,

    output event_t               frame_events,
    output logic   [COUNT_W-1:0] corrected_ones,
    output logic   [COUNT_W-1:0] corrected_zeros
);

  hv_flow_if flow ();
  hv_slot_if chain_out ();
  hv_channel_if channel ();
  hv_decision_if decision ();
  hv_event_if egress_events ();
  hv_event_if corrected_events ();

  assign flow.advance_next = advance_next;
  assign credit = flow.credit;
  assign chain_out.tag = chain_tag;
  assign chain_out.posterior = chain_posterior;
  assign chain_out.check = chain_check;
  assign chain_out.record_valid = chain_record_valid;
  assign chain_out.record = chain_record;
  assign chain_out.ecc = chain_ecc;
  assign channel.hard = channel_hard;
  assign frame_events = egress_events.events;
  assign corrected_ones = corrected_events.corrected_ones;
  assign corrected_zeros = corrected_events.corrected_zeros;

  // Each source drives its other fields to zero, as the register file expects
  logic unused_zero_fields;
  assign unused_zero_fields = ^{
      egress_events.corrected_ones, egress_events.corrected_zeros, corrected_events.events
  };

  hv_syndrome #(
      .STATS_EN(STATS_EN),
      .SOFT_EN (SOFT_EN)
  ) u_syndrome (
      .clk             (clk),
      .rst_n           (rst_n),
      .flow            (flow),
      .chain_out       (chain_out),
      .channel         (channel),
      .decision        (decision),
      .corrected_events(corrected_events)
  );

  hv_egress #(
      .SOFT_EN(SOFT_EN)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .flow           (flow),
      .decision       (decision),
      .dec_out_tvalid (dec_out_tvalid),
      .dec_out_tready (dec_out_tready),
      .dec_out_tdata  (dec_out_tdata),
      .dec_out_tlast  (dec_out_tlast),
      .dec_out_tuser  (dec_out_tuser),
      .soft_out_tvalid(soft_out_tvalid),
      .soft_out_tready(soft_out_tready),
      .soft_out_tdata (soft_out_tdata),
      .soft_out_tlast (soft_out_tlast),
      .events         (egress_events)
  );

endmodule
