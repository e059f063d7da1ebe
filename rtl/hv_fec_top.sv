// Helvellyn-FEC top level
//
// The decoder is one lockstep pipeline from the LLR ingress through the twelve
// stages to the egress, moved by the advance that the frame scheduler computes.
// The encoder runs beside it on its own streams. Both take their profiles from
// the register file's two table banks through their own table ports, and stamp
// each descriptor with the active bank as it is accepted.
module hv_fec_top
  import hv_pkg::*;
#(
    parameter bit ENCODER_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit SHORTENING_EN = 1'b1,
    parameter bit SOFT_EN = 1'b1,
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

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

    output logic irq,

    // Decoder descriptors
    input  logic              dec_desc_tvalid,
    output logic              dec_desc_tready,
    input  logic [DESC_W-1:0] dec_desc_tdata,

    // LLR slots
    input  logic                  llr_tvalid,
    output logic                  llr_tready,
    input  logic [LLR_SLOT_W-1:0] llr_tdata,
    input  logic                  llr_tlast,

    // Decoded information
    output logic                  dec_out_tvalid,
    input  logic                  dec_out_tready,
    output logic [    BEAT_W-1:0] dec_out_tdata,
    output logic                  dec_out_tlast,
    output logic [DEC_USER_W-1:0] dec_out_tuser,

    // Soft values of the decoded information
    output logic                   soft_out_tvalid,
    input  logic                   soft_out_tready,
    output logic [SOFT_BEAT_W-1:0] soft_out_tdata,
    output logic                   soft_out_tlast,

    // Encoder descriptors
    input  logic              enc_desc_tvalid,
    output logic              enc_desc_tready,
    input  logic [DESC_W-1:0] enc_desc_tdata,

    // Information to encode
    input  logic              enc_in_tvalid,
    output logic              enc_in_tready,
    input  logic [BEAT_W-1:0] enc_in_tdata,
    input  logic              enc_in_tlast,

    // Coded slots
    output logic                    enc_out_tvalid,
    input  logic                    enc_out_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out_tdata,
    output logic                    enc_out_tlast,
    output logic [  ENC_USER_W-1:0] enc_out_tuser
);

  // Observation copy of the decoder advance
  logic advance;

  hv_table_if dec_table ();
  hv_table_if enc_table ();
  hv_bank_if dec_bank ();
  hv_bank_if enc_bank ();
  hv_event_if dec_events ();
  hv_event_if corrected_events ();
  hv_event_if enc_events ();
  hv_flow_if flow ();
  hv_ingress_if ingress ();
  hv_slot_if chain_in ();
  hv_slot_if chain_out ();
  hv_channel_if channel ();
  hv_decision_if decision ();
  hv_ecc_if ecc ();

  // Registers and tables
  hv_regs #(
      .ENCODER_EN(ENCODER_EN),
      .STATS_EN(STATS_EN),
      .SHORTENING_EN(SHORTENING_EN),
      .SOFT_EN(SOFT_EN),
      .ECC_EN(ECC_EN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .dec_table(dec_table),
      .enc_table(enc_table),
      .dec_bank(dec_bank),
      .enc_bank(enc_bank),
      .dec_events(dec_events),
      .corrected_events(corrected_events),
      .enc_events(enc_events),
      .ecc(ecc)
  );

  // Decoder front end
  hv_frame_sched #(
      .SHORTENING_EN(SHORTENING_EN)
  ) u_frame_sched (
      .clk(clk),
      .rst_n(rst_n),
      .desc_tvalid(dec_desc_tvalid),
      .desc_tready(dec_desc_tready),
      .desc_tdata(dec_desc_tdata),
      .profile_table(dec_table),
      .bank(dec_bank),
      .ingress(ingress),
      .flow(flow),
      .advance(advance)
  );

  hv_llr_ingress #(
      .STATS_EN(STATS_EN)
  ) u_llr_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tlast(llr_tlast),
      .control(ingress),
      .flow(flow),
      .chain_in(chain_in),
      .channel(channel)
  );

  // Stage chain
  hv_stage_chain #(
      .ECC_EN(ECC_EN)
  ) u_stage_chain (
      .clk(clk),
      .rst_n(rst_n),
      .flow(flow),
      .chain_in(chain_in),
      .chain_out(chain_out),
      .ecc(ecc)
  );

  // Decoder back end
  hv_syndrome #(
      .STATS_EN(STATS_EN),
      .SOFT_EN (SOFT_EN)
  ) u_syndrome (
      .clk(clk),
      .rst_n(rst_n),
      .flow(flow),
      .chain_out(chain_out),
      .channel(channel),
      .decision(decision),
      .corrected_events(corrected_events)
  );

  hv_egress #(
      .SOFT_EN(SOFT_EN)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .flow(flow),
      .decision(decision),
      .dec_out_tvalid(dec_out_tvalid),
      .dec_out_tready(dec_out_tready),
      .dec_out_tdata(dec_out_tdata),
      .dec_out_tlast(dec_out_tlast),
      .dec_out_tuser(dec_out_tuser),
      .soft_out_tvalid(soft_out_tvalid),
      .soft_out_tready(soft_out_tready),
      .soft_out_tdata(soft_out_tdata),
      .soft_out_tlast(soft_out_tlast),
      .events(dec_events)
  );

  // Encoder
  if (ENCODER_EN) begin : g_encoder
    hv_encoder #(
        .SHORTENING_EN(SHORTENING_EN)
    ) u_encoder (
        .clk(clk),
        .rst_n(rst_n),
        .enc_desc_tvalid(enc_desc_tvalid),
        .enc_desc_tready(enc_desc_tready),
        .enc_desc_tdata(enc_desc_tdata),
        .enc_in_tvalid(enc_in_tvalid),
        .enc_in_tready(enc_in_tready),
        .enc_in_tdata(enc_in_tdata),
        .enc_in_tlast(enc_in_tlast),
        .enc_out_tvalid(enc_out_tvalid),
        .enc_out_tready(enc_out_tready),
        .enc_out_tdata(enc_out_tdata),
        .enc_out_tlast(enc_out_tlast),
        .enc_out_tuser(enc_out_tuser),
        .profiles(enc_table),
        .bank(enc_bank),
        .events(enc_events)
    );
  end else begin : g_no_encoder
    logic unused_encoder_inputs;

    assign unused_encoder_inputs = ^{
            enc_desc_tvalid,
            enc_desc_tdata,
            enc_in_tvalid,
            enc_in_tdata,
            enc_in_tlast,
            enc_out_tready
        };
    assign enc_desc_tready = 1'b0;
    assign enc_in_tready = 1'b0;
    assign enc_out_tvalid = 1'b0;
    assign enc_out_tdata = '0;
    assign enc_out_tlast = 1'b0;
    assign enc_out_tuser = '0;
    assign enc_table.request = 1'b0;
    assign enc_table.bank = '0;
    assign enc_table.profile = '0;
    assign enc_bank.in_use = '0;
    assign enc_events.events = '0;
    assign enc_events.corrected_ones = '0;
    assign enc_events.corrected_zeros = '0;
  end

endmodule
