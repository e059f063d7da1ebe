// The bonded block's APB bridge, shell registers, lockstep check and three forks, wired as in
// hv_fec_bond, with flat ports in place of the instances, the LLR lanes and the status merge
module hv_bond_control_alone
  import hv_pkg::*;
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 of the bonded block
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
    output logic                   irq,

    // APB4 of the instances
    output logic [LANES-1:0][APB_ADDR_W-1:0] lane_paddr,
    output logic [LANES-1:0]                 lane_psel,
    output logic [LANES-1:0]                 lane_penable,
    output logic [LANES-1:0]                 lane_pwrite,
    output logic [LANES-1:0][APB_DATA_W-1:0] lane_pwdata,
    output logic [LANES-1:0][           3:0] lane_pstrb,
    output logic [LANES-1:0][           2:0] lane_pprot,
    input  logic [LANES-1:0][APB_DATA_W-1:0] lane_prdata,
    input  logic [LANES-1:0]                 lane_pready,
    input  logic [LANES-1:0]                 lane_pslverr,
    input  logic [LANES-1:0]                 lane_irq,

    // Lockstep check and framing events
    input  lane_control_t [LANES-1:0] control,
    input  lane_flags_t   [LANES-1:0] written,
    output logic                      fault,

    // Decoder descriptors and the lanes' length FIFOs
    input  logic             dec_desc_tvalid,
    output logic             dec_desc_tready,
    input  logic [LANES-1:0] length_room,
    output logic             length_push,
    input  logic [LANES-1:0] lane_dec_desc_tready,
    output logic [LANES-1:0] lane_dec_desc_tvalid,

    // Encoder descriptors
    input  logic             enc_desc_tvalid,
    output logic             enc_desc_tready,
    input  logic [LANES-1:0] lane_enc_desc_tready,
    output logic [LANES-1:0] lane_enc_desc_tvalid,

    // Information to encode
    input  logic             enc_in_tvalid,
    output logic             enc_in_tready,
    input  logic [LANES-1:0] lane_enc_in_tready,
    output logic [LANES-1:0] lane_enc_in_tvalid
);

  hv_bond_event_if events ();
  hv_apb_if #(.ADDR_W(APB_ADDR_W)) lane0_apb ();
  hv_apb_if #(.ADDR_W(APB_ADDR_W)) lane1_apb ();
  hv_apb_if #(.ADDR_W(APB_ADDR_W)) shell_apb ();

  assign fault = events.fault;
  assign events.written = written;

  // Instance links
  assign lane_paddr = {lane1_apb.paddr, lane0_apb.paddr};
  assign lane_psel = {lane1_apb.psel, lane0_apb.psel};
  assign lane_penable = {lane1_apb.penable, lane0_apb.penable};
  assign lane_pwrite = {lane1_apb.pwrite, lane0_apb.pwrite};
  assign lane_pwdata = {lane1_apb.pwdata, lane0_apb.pwdata};
  assign lane_pstrb = {lane1_apb.pstrb, lane0_apb.pstrb};
  assign lane_pprot = {lane1_apb.pprot, lane0_apb.pprot};
  assign lane0_apb.prdata = lane_prdata[0];
  assign lane0_apb.pready = lane_pready[0];
  assign lane0_apb.pslverr = lane_pslverr[0];
  assign lane1_apb.prdata = lane_prdata[1];
  assign lane1_apb.pready = lane_pready[1];
  assign lane1_apb.pslverr = lane_pslverr[1];

  // APB bridge and shell registers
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
      .pready (pready),
      .pslverr(pslverr),
      .lane0  (lane0_apb),
      .lane1  (lane1_apb),
      .shell  (shell_apb),
      .events (events)
  );

  hv_bond_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb     (shell_apb),
      .events  (events),
      .lane_irq(lane_irq),
      .irq     (irq)
  );

  // Lockstep check
  hv_bond_lockstep u_lockstep (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(control),
      .events (events)
  );

  // Forks
  logic unused_enc_desc_transfer;
  logic unused_enc_in_transfer;

  hv_bond_fork u_dec_desc_fork (
      .in_tvalid  (dec_desc_tvalid),
      .in_tready  (dec_desc_tready),
      .room       (&length_room),
      .lane_tready(lane_dec_desc_tready),
      .lane_tvalid(lane_dec_desc_tvalid),
      .transfer   (length_push),
      .fault      (fault)
  );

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

endmodule
