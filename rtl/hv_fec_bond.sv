// Helvellyn-FEC bonded block: two hv_fec_top instances in lockstep for an 80 Gb/s-class link
//
// Both instances see the same value on every input pin in every cycle. The forks hand a descriptor
// or an information beat to both in the cycle in which both are ready, the LLR lanes line up each
// lane's slots into equal packets for the join, and each lane's coded slots leave through a FIFO of
// their own. dec_out and soft_out follow lane 0, and the lockstep unit compares the instances'
// control outputs in every cycle.
module hv_fec_bond
  import hv_pkg::*;
  import hv_bond_pkg::*;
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
    input  logic [BOND_ADDR_W-1:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [ APB_DATA_W-1:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic [ APB_DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr,

    output logic irq,

    // Decoder descriptors, one per pair
    input  logic              dec_desc_tvalid,
    output logic              dec_desc_tready,
    input  logic [DESC_W-1:0] dec_desc_tdata,

    // LLR slots of lane 0
    input  logic                  llr0_tvalid,
    output logic                  llr0_tready,
    input  logic [LLR_SLOT_W-1:0] llr0_tdata,
    input  logic                  llr0_tlast,

    // LLR slots of lane 1
    input  logic                  llr1_tvalid,
    output logic                  llr1_tready,
    input  logic [LLR_SLOT_W-1:0] llr1_tdata,
    input  logic                  llr1_tlast,

    // Decoded information, lane 0 in the low half
    output logic                       dec_out_tvalid,
    input  logic                       dec_out_tready,
    output logic [    BOND_BEAT_W-1:0] dec_out_tdata,
    output logic                       dec_out_tlast,
    output logic [BOND_DEC_USER_W-1:0] dec_out_tuser,

    // Soft values, lane 0 in the low half
    output logic                        soft_out_tvalid,
    input  logic                        soft_out_tready,
    output logic [BOND_SOFT_BEAT_W-1:0] soft_out_tdata,
    output logic                        soft_out_tlast,

    // Encoder descriptors, one per pair
    input  logic              enc_desc_tvalid,
    output logic              enc_desc_tready,
    input  logic [DESC_W-1:0] enc_desc_tdata,

    // Information to encode, lane 0 in the low half
    input  logic                   enc_in_tvalid,
    output logic                   enc_in_tready,
    input  logic [BOND_BEAT_W-1:0] enc_in_tdata,
    input  logic                   enc_in_tlast,

    // Coded slots of lane 0
    output logic                    enc_out0_tvalid,
    input  logic                    enc_out0_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out0_tdata,
    output logic                    enc_out0_tlast,
    output logic [  ENC_USER_W-1:0] enc_out0_tuser,

    // Coded slots of lane 1
    output logic                    enc_out1_tvalid,
    input  logic                    enc_out1_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out1_tdata,
    output logic                    enc_out1_tlast,
    output logic [  ENC_USER_W-1:0] enc_out1_tuser
);

  // Shared state of the shell
  hv_bond_event_if events ();

  logic fault;

  assign fault = events.fault;

  // Instance outputs
  logic [LANES-1:0] lane_dec_desc_tready;
  logic [LANES-1:0] lane_llr_tready;
  logic [LANES-1:0] lane_dec_out_tvalid;
  logic [LANES-1:0][BEAT_W-1:0] lane_dec_out_tdata;
  logic [LANES-1:0] lane_dec_out_tlast;
  logic [LANES-1:0][DEC_USER_W-1:0] lane_dec_out_tuser;
  logic [LANES-1:0] lane_soft_out_tvalid;
  logic [LANES-1:0][SOFT_BEAT_W-1:0] lane_soft_out_tdata;
  logic [LANES-1:0] lane_soft_out_tlast;
  logic [LANES-1:0] lane_enc_desc_tready;
  logic [LANES-1:0] lane_enc_in_tready;
  logic [LANES-1:0] lane_irq;

  // Instance inputs from the forks and the join
  logic [LANES-1:0] lane_dec_desc_tvalid;
  logic [LANES-1:0] lane_enc_desc_tvalid;
  logic [LANES-1:0] lane_enc_in_tvalid;
  logic join_llr_tvalid;
  logic [LANES-1:0][LLR_SLOT_W-1:0] join_llr_tdata;
  logic join_llr_tlast;

  // Inputs that both instances share, one net per instance, so that a testbench can force one
  // instance's pin alone
  logic [LANES-1:0][DESC_W-1:0] lane_dec_desc_tdata;
  logic [LANES-1:0] lane_llr_tvalid;
  logic [LANES-1:0] lane_llr_tlast;
  logic [LANES-1:0] lane_dec_out_tready;
  logic [LANES-1:0] lane_soft_out_tready;
  logic [LANES-1:0][DESC_W-1:0] lane_enc_desc_tdata;
  logic [LANES-1:0] lane_enc_in_tlast;

  assign lane_dec_desc_tdata = {LANES{dec_desc_tdata}};
  assign lane_llr_tvalid = {LANES{join_llr_tvalid}};
  assign lane_llr_tlast = {LANES{join_llr_tlast}};
  assign lane_dec_out_tready = {LANES{dec_out_tready}};
  assign lane_soft_out_tready = {LANES{soft_out_tready}};
  assign lane_enc_desc_tdata = {LANES{enc_desc_tdata}};
  assign lane_enc_in_tlast = {LANES{enc_in_tlast}};

  hv_apb_if #(.ADDR_W(APB_ADDR_W)) lane0_apb ();
  hv_apb_if #(.ADDR_W(APB_ADDR_W)) lane1_apb ();
  hv_apb_if #(.ADDR_W(APB_ADDR_W)) shell_apb ();

  hv_stream_if #(
      .DATA_W(SLOT_SYMBOLS),
      .USER_W(ENC_USER_W)
  ) lane0_coded ();
  hv_stream_if #(
      .DATA_W(SLOT_SYMBOLS),
      .USER_W(ENC_USER_W)
  ) lane1_coded ();

  // Instances
  hv_fec_top #(
      .ENCODER_EN(ENCODER_EN),
      .STATS_EN(STATS_EN),
      .SHORTENING_EN(SHORTENING_EN),
      .SOFT_EN(SOFT_EN),
      .ECC_EN(ECC_EN)
  ) u_lane0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (lane0_apb.paddr),
      .psel           (lane0_apb.psel),
      .penable        (lane0_apb.penable),
      .pwrite         (lane0_apb.pwrite),
      .pwdata         (lane0_apb.pwdata),
      .pstrb          (lane0_apb.pstrb),
      .pprot          (lane0_apb.pprot),
      .prdata         (lane0_apb.prdata),
      .pready         (lane0_apb.pready),
      .pslverr        (lane0_apb.pslverr),
      .irq            (lane_irq[0]),
      .dec_desc_tvalid(lane_dec_desc_tvalid[0]),
      .dec_desc_tready(lane_dec_desc_tready[0]),
      .dec_desc_tdata (lane_dec_desc_tdata[0]),
      .llr_tvalid     (lane_llr_tvalid[0]),
      .llr_tready     (lane_llr_tready[0]),
      .llr_tdata      (join_llr_tdata[0]),
      .llr_tlast      (lane_llr_tlast[0]),
      .dec_out_tvalid (lane_dec_out_tvalid[0]),
      .dec_out_tready (lane_dec_out_tready[0]),
      .dec_out_tdata  (lane_dec_out_tdata[0]),
      .dec_out_tlast  (lane_dec_out_tlast[0]),
      .dec_out_tuser  (lane_dec_out_tuser[0]),
      .soft_out_tvalid(lane_soft_out_tvalid[0]),
      .soft_out_tready(lane_soft_out_tready[0]),
      .soft_out_tdata (lane_soft_out_tdata[0]),
      .soft_out_tlast (lane_soft_out_tlast[0]),
      .enc_desc_tvalid(lane_enc_desc_tvalid[0]),
      .enc_desc_tready(lane_enc_desc_tready[0]),
      .enc_desc_tdata (lane_enc_desc_tdata[0]),
      .enc_in_tvalid  (lane_enc_in_tvalid[0]),
      .enc_in_tready  (lane_enc_in_tready[0]),
      .enc_in_tdata   (enc_in_tdata[BEAT_W-1:0]),
      .enc_in_tlast   (lane_enc_in_tlast[0]),
      .enc_out_tvalid (lane0_coded.tvalid),
      .enc_out_tready (lane0_coded.tready),
      .enc_out_tdata  (lane0_coded.tdata),
      .enc_out_tlast  (lane0_coded.tlast),
      .enc_out_tuser  (lane0_coded.tuser)
  );

  hv_fec_top #(
      .ENCODER_EN(ENCODER_EN),
      .STATS_EN(STATS_EN),
      .SHORTENING_EN(SHORTENING_EN),
      .SOFT_EN(SOFT_EN),
      .ECC_EN(ECC_EN)
  ) u_lane1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (lane1_apb.paddr),
      .psel           (lane1_apb.psel),
      .penable        (lane1_apb.penable),
      .pwrite         (lane1_apb.pwrite),
      .pwdata         (lane1_apb.pwdata),
      .pstrb          (lane1_apb.pstrb),
      .pprot          (lane1_apb.pprot),
      .prdata         (lane1_apb.prdata),
      .pready         (lane1_apb.pready),
      .pslverr        (lane1_apb.pslverr),
      .irq            (lane_irq[1]),
      .dec_desc_tvalid(lane_dec_desc_tvalid[1]),
      .dec_desc_tready(lane_dec_desc_tready[1]),
      .dec_desc_tdata (lane_dec_desc_tdata[1]),
      .llr_tvalid     (lane_llr_tvalid[1]),
      .llr_tready     (lane_llr_tready[1]),
      .llr_tdata      (join_llr_tdata[1]),
      .llr_tlast      (lane_llr_tlast[1]),
      .dec_out_tvalid (lane_dec_out_tvalid[1]),
      .dec_out_tready (lane_dec_out_tready[1]),
      .dec_out_tdata  (lane_dec_out_tdata[1]),
      .dec_out_tlast  (lane_dec_out_tlast[1]),
      .dec_out_tuser  (lane_dec_out_tuser[1]),
      .soft_out_tvalid(lane_soft_out_tvalid[1]),
      .soft_out_tready(lane_soft_out_tready[1]),
      .soft_out_tdata (lane_soft_out_tdata[1]),
      .soft_out_tlast (lane_soft_out_tlast[1]),
      .enc_desc_tvalid(lane_enc_desc_tvalid[1]),
      .enc_desc_tready(lane_enc_desc_tready[1]),
      .enc_desc_tdata (lane_enc_desc_tdata[1]),
      .enc_in_tvalid  (lane_enc_in_tvalid[1]),
      .enc_in_tready  (lane_enc_in_tready[1]),
      .enc_in_tdata   (enc_in_tdata[BOND_BEAT_W-1:BEAT_W]),
      .enc_in_tlast   (lane_enc_in_tlast[1]),
      .enc_out_tvalid (lane1_coded.tvalid),
      .enc_out_tready (lane1_coded.tready),
      .enc_out_tdata  (lane1_coded.tdata),
      .enc_out_tlast  (lane1_coded.tlast),
      .enc_out_tuser  (lane1_coded.tuser)
  );

  // APB bridge and shell registers
  logic bridge_pready;
  logic shell_irq;

  hv_bond_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (bridge_pready),
      .pslverr(pslverr),
      .lane0  (lane0_apb),
      .lane1  (lane1_apb),
      .shell  (shell_apb),
      .events (events)
  );

  hv_bond_regs #(
      .STATS_EN(STATS_EN)
  ) u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb     (shell_apb),
      .events  (events),
      .lane_irq(lane_irq),
      .irq     (shell_irq)
  );

  assign pready = rst_n && bridge_pready;
  assign irq = rst_n && (|lane_irq || shell_irq);

  // Lockstep check
  lane_control_t [LANES-1:0] lane_control;

  assign lane_control[0] = '{
          pready: lane0_apb.pready,
          enc_out_tlast: lane0_coded.tlast,
          enc_out_tvalid: lane0_coded.tvalid,
          enc_in_tready: lane_enc_in_tready[0],
          enc_desc_tready: lane_enc_desc_tready[0],
          soft_out_tlast: lane_soft_out_tlast[0],
          soft_out_tvalid: lane_soft_out_tvalid[0],
          dec_out_tlast: lane_dec_out_tlast[0],
          dec_out_tvalid: lane_dec_out_tvalid[0],
          llr_tready: lane_llr_tready[0],
          dec_desc_tready: lane_dec_desc_tready[0]
      };
  assign lane_control[1] = '{
          pready: lane1_apb.pready,
          enc_out_tlast: lane1_coded.tlast,
          enc_out_tvalid: lane1_coded.tvalid,
          enc_in_tready: lane_enc_in_tready[1],
          enc_desc_tready: lane_enc_desc_tready[1],
          soft_out_tlast: lane_soft_out_tlast[1],
          soft_out_tvalid: lane_soft_out_tvalid[1],
          dec_out_tlast: lane_dec_out_tlast[1],
          dec_out_tvalid: lane_dec_out_tvalid[1],
          llr_tready: lane_llr_tready[1],
          dec_desc_tready: lane_dec_desc_tready[1]
      };

  hv_bond_lockstep u_lockstep (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(lane_control),
      .events (events)
  );

  // Decoder descriptors, held back while either lane's length FIFO is full
  descriptor_t dec_desc;
  logic dec_desc_transfer;

  hv_bond_length_if lane0_length ();
  hv_bond_length_if lane1_length ();

  assign dec_desc = descriptor_t'(dec_desc_tdata);

  hv_bond_fork u_dec_desc_fork (
      .in_tvalid  (dec_desc_tvalid),
      .in_tready  (dec_desc_tready),
      .room       (lane0_length.room && lane1_length.room),
      .lane_tready(lane_dec_desc_tready),
      .lane_tvalid(lane_dec_desc_tvalid),
      .transfer   (dec_desc_transfer),
      .fault      (fault)
  );

  assign lane0_length.push   = dec_desc_transfer;
  assign lane0_length.length = dec_desc.length;
  assign lane1_length.push   = dec_desc_transfer;
  assign lane1_length.length = dec_desc.length;

  // LLR lanes and join
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) lane0_llr ();
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) lane1_llr ();
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) lane0_framed ();
  hv_stream_if #(.DATA_W(LLR_SLOT_W)) lane1_framed ();
  hv_bond_flag_if lane0_flags ();
  hv_bond_flag_if lane1_flags ();

  assign lane0_llr.tvalid = llr0_tvalid;
  assign llr0_tready = lane0_llr.tready;
  assign lane0_llr.tdata = llr0_tdata;
  assign lane0_llr.tlast = llr0_tlast;
  assign lane0_llr.tuser = '0;

  assign lane1_llr.tvalid = llr1_tvalid;
  assign llr1_tready = lane1_llr.tready;
  assign lane1_llr.tdata = llr1_tdata;
  assign lane1_llr.tlast = llr1_tlast;
  assign lane1_llr.tuser = '0;

  hv_bond_llr_lane u_llr_lane0 (
      .clk   (clk),
      .rst_n (rst_n),
      .llr   (lane0_llr),
      .length(lane0_length),
      .framed(lane0_framed),
      .flags (lane0_flags)
  );

  hv_bond_llr_lane u_llr_lane1 (
      .clk   (clk),
      .rst_n (rst_n),
      .llr   (lane1_llr),
      .length(lane1_length),
      .framed(lane1_framed),
      .flags (lane1_flags)
  );

  hv_bond_join u_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane0     (lane0_framed),
      .lane1     (lane1_framed),
      .fault     (fault),
      .llr_tvalid(join_llr_tvalid),
      .llr0_tdata(join_llr_tdata[0]),
      .llr1_tdata(join_llr_tdata[1]),
      .llr_tlast (join_llr_tlast),
      .llr_tready(lane_llr_tready)
  );

  // Decoder outputs, paced by lane 0
  hv_bond_status u_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane0_flags   (lane0_flags),
      .lane1_flags   (lane1_flags),
      .dec_out_tvalid(lane_dec_out_tvalid[0]),
      .dec_out_tready(dec_out_tready),
      .dec_out_tlast (lane_dec_out_tlast[0]),
      .lane_tuser    (lane_dec_out_tuser),
      .dec_out_tuser (dec_out_tuser),
      .events        (events)
  );

  assign dec_out_tvalid  = lane_dec_out_tvalid[0];
  assign dec_out_tdata   = lane_dec_out_tdata;
  assign dec_out_tlast   = lane_dec_out_tlast[0];

  assign soft_out_tvalid = lane_soft_out_tvalid[0];
  assign soft_out_tdata  = lane_soft_out_tdata;
  assign soft_out_tlast  = lane_soft_out_tlast[0];

  // Encoder descriptors and information
  logic unused_enc_desc_transfer;
  logic unused_enc_in_transfer;

  hv_bond_fork u_enc_desc_fork (
      .in_tvalid  (enc_desc_tvalid),
      .in_tready  (enc_desc_tready),
      .room       (1'b1),
      .lane_tready(lane_enc_desc_tready),
      .lane_tvalid(lane_enc_desc_tvalid),
      .transfer   (unused_enc_desc_transfer),
      .fault      (fault)
  );

  hv_bond_fork u_enc_in_fork (
      .in_tvalid  (enc_in_tvalid),
      .in_tready  (enc_in_tready),
      .room       (1'b1),
      .lane_tready(lane_enc_in_tready),
      .lane_tvalid(lane_enc_in_tvalid),
      .transfer   (unused_enc_in_transfer),
      .fault      (fault)
  );

  // Coded slots
  if (ENCODER_EN) begin : g_enc_out
    logic [LANES-1:0] enc_out_room;
    logic take;

    hv_stream_if #(
        .DATA_W(SLOT_SYMBOLS),
        .USER_W(ENC_USER_W)
    ) enc_out0 ();
    hv_stream_if #(
        .DATA_W(SLOT_SYMBOLS),
        .USER_W(ENC_USER_W)
    ) enc_out1 ();

    assign take = &enc_out_room;

    hv_bond_enc_out u_enc_out0 (
        .clk  (clk),
        .rst_n(rst_n),
        .coded(lane0_coded),
        .take (take),
        .room (enc_out_room[0]),
        .port (enc_out0)
    );

    hv_bond_enc_out u_enc_out1 (
        .clk  (clk),
        .rst_n(rst_n),
        .coded(lane1_coded),
        .take (take),
        .room (enc_out_room[1]),
        .port (enc_out1)
    );

    assign enc_out0_tvalid = enc_out0.tvalid;
    assign enc_out0.tready = enc_out0_tready;
    assign enc_out0_tdata  = enc_out0.tdata;
    assign enc_out0_tlast  = enc_out0.tlast;
    assign enc_out0_tuser  = enc_out0.tuser;

    assign enc_out1_tvalid = enc_out1.tvalid;
    assign enc_out1.tready = enc_out1_tready;
    assign enc_out1_tdata  = enc_out1.tdata;
    assign enc_out1_tlast  = enc_out1.tlast;
    assign enc_out1_tuser  = enc_out1.tuser;
  end else begin : g_no_enc_out
    logic unused_enc_out;

    assign unused_enc_out = ^{
            lane0_coded.tvalid,
            lane0_coded.tdata,
            lane0_coded.tlast,
            lane0_coded.tuser,
            lane1_coded.tvalid,
            lane1_coded.tdata,
            lane1_coded.tlast,
            lane1_coded.tuser,
            enc_out0_tready,
            enc_out1_tready
        };
    assign lane0_coded.tready = 1'b0;
    assign lane1_coded.tready = 1'b0;
    assign enc_out0_tvalid = 1'b0;
    assign enc_out0_tdata = '0;
    assign enc_out0_tlast = 1'b0;
    assign enc_out0_tuser = '0;
    assign enc_out1_tvalid = 1'b0;
    assign enc_out1_tdata = '0;
    assign enc_out1_tlast = 1'b0;
    assign enc_out1_tuser = '0;
  end

  // Descriptor fields that only the instances read
  logic unused_descriptor;

  assign unused_descriptor = ^{
          dec_desc.shorten,
          dec_desc.reserved,
          dec_desc.profile,
          dec_desc.tag,
          unused_enc_desc_transfer,
          unused_enc_in_transfer
      };

endmodule
