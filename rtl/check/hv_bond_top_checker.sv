// Assertions on the ports of hv_fec_bond
module hv_bond_top_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter bit ENCODER_EN = 1'b1,
    parameter bit SOFT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [BOND_ADDR_W-1:0] paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,

    // Input streams
    input logic                   dec_desc_tvalid,
    input logic                   dec_desc_tready,
    input logic [     DESC_W-1:0] dec_desc_tdata,
    input logic                   llr0_tvalid,
    input logic                   llr0_tready,
    input logic [ LLR_SLOT_W-1:0] llr0_tdata,
    input logic                   llr0_tlast,
    input logic                   llr1_tvalid,
    input logic                   llr1_tready,
    input logic [ LLR_SLOT_W-1:0] llr1_tdata,
    input logic                   llr1_tlast,
    input logic                   enc_desc_tvalid,
    input logic                   enc_desc_tready,
    input logic [     DESC_W-1:0] enc_desc_tdata,
    input logic                   enc_in_tvalid,
    input logic                   enc_in_tready,
    input logic [BOND_BEAT_W-1:0] enc_in_tdata,
    input logic                   enc_in_tlast,

    // Output streams
    input logic                        dec_out_tvalid,
    input logic                        dec_out_tready,
    input logic [     BOND_BEAT_W-1:0] dec_out_tdata,
    input logic                        dec_out_tlast,
    input logic [ BOND_DEC_USER_W-1:0] dec_out_tuser,
    input logic                        soft_out_tvalid,
    input logic                        soft_out_tready,
    input logic [BOND_SOFT_BEAT_W-1:0] soft_out_tdata,
    input logic                        soft_out_tlast,
    input logic                        enc_out0_tvalid,
    input logic                        enc_out0_tready,
    input logic [    SLOT_SYMBOLS-1:0] enc_out0_tdata,
    input logic                        enc_out0_tlast,
    input logic [      ENC_USER_W-1:0] enc_out0_tuser,
    input logic                        enc_out1_tvalid,
    input logic                        enc_out1_tready,
    input logic [    SLOT_SYMBOLS-1:0] enc_out1_tdata,
    input logic                        enc_out1_tlast,
    input logic [      ENC_USER_W-1:0] enc_out1_tuser,

    // Shell state
    input logic             fault,
    input logic [LANES-1:0] lane_dec_desc_tready,
    input logic [LANES-1:0] length_room
);

  default clocking @(posedge clk);
  endclocking

  // The reset is sampled like every other signal. The formatter splits this line badly.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  logic [8:0] output_controls;

  assign output_controls = {
    dec_desc_tready,
    llr0_tready,
    llr1_tready,
    enc_desc_tready,
    enc_in_tready,
    dec_out_tvalid,
    soft_out_tvalid,
    enc_out0_tvalid,
    enc_out1_tvalid
  };

  // Outputs known after reset, and quiet in it
  controls_known :
  assert property (!$isunknown(
      {output_controls, dec_out_tlast, soft_out_tlast, enc_out0_tlast, enc_out1_tlast, pready, irq}
  ))
  else $error("unknown control output");

  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> output_controls == '0 && !pready && !irq)
  else $error("tready, tvalid, pready or irq high in reset");

  last_with_valid :
  assert property (disable iff (1'b0) (!dec_out_tlast || dec_out_tvalid) &&
      (!soft_out_tlast || soft_out_tvalid) && (!enc_out0_tlast || enc_out0_tvalid) &&
      (!enc_out1_tlast || enc_out1_tvalid))
  else $error("tlast high without tvalid");

  // Input sources keep an offered item until its transfer
  dec_desc_source_holds :
  assert property (dec_desc_tvalid && !dec_desc_tready |=> dec_desc_tvalid && $stable(
      dec_desc_tdata
  ))
  else $error("dec_desc descriptor dropped or changed before its transfer");

  llr0_source_holds :
  assert property (llr0_tvalid && !llr0_tready |=> llr0_tvalid && $stable({llr0_tdata, llr0_tlast}))
  else $error("llr0 slot dropped or changed before its transfer");

  llr1_source_holds :
  assert property (llr1_tvalid && !llr1_tready |=> llr1_tvalid && $stable({llr1_tdata, llr1_tlast}))
  else $error("llr1 slot dropped or changed before its transfer");

  enc_desc_source_holds :
  assert property (enc_desc_tvalid && !enc_desc_tready |=> enc_desc_tvalid && $stable(
      enc_desc_tdata
  ))
  else $error("enc_desc descriptor dropped or changed before its transfer");

  enc_in_source_holds :
  assert property (enc_in_tvalid && !enc_in_tready |=> enc_in_tvalid && $stable(
      {enc_in_tdata, enc_in_tlast}
  ))
  else $error("enc_in beat dropped or changed before its transfer");

  // Output streams hold an offered item until its transfer
  dec_out_holds :
  assert property (dec_out_tvalid && !dec_out_tready |=> dec_out_tvalid && $stable(
      {dec_out_tdata, dec_out_tlast, dec_out_tuser}
  ))
  else $error("dec_out beat dropped or changed before its transfer");

  soft_out_holds :
  assert property (soft_out_tvalid && !soft_out_tready |=> soft_out_tvalid && $stable(
      {soft_out_tdata, soft_out_tlast}
  ))
  else $error("soft_out beat dropped or changed before its transfer");

  enc_out0_holds :
  assert property (enc_out0_tvalid && !enc_out0_tready |=> enc_out0_tvalid && $stable(
      {enc_out0_tdata, enc_out0_tlast, enc_out0_tuser}
  ))
  else $error("enc_out0 slot dropped or changed before its transfer");

  enc_out1_holds :
  assert property (enc_out1_tvalid && !enc_out1_tready |=> enc_out1_tvalid && $stable(
      {enc_out1_tdata, enc_out1_tlast, enc_out1_tuser}
  ))
  else $error("enc_out1 slot dropped or changed before its transfer");

  status_on_last_only :
  assert property (!fault && dec_out_tvalid && !dec_out_tlast |-> dec_out_tuser == '0)
  else $error("status on a dec_out beat that is not a pair's last");

  // APB4: setup then access, and the request held until pready, with pwdata only on writes
  apb_access_follows_setup :
  assert property (psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by its access phase");

  apb_request_holds :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pstrb}
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("APB request changed or dropped before pready");

  apb_outputs_known :
  assert property (psel && penable && pready |-> !$isunknown(pslverr))
  else $error("unknown pslverr on a completed APB transfer");

  // The instances hold fewer descriptors than a length FIFO, so the FIFOs never hold one back
  length_room_while_ready :
  assert property (!fault && lane_dec_desc_tready == '1 |-> length_room == '1)
  else $error("length FIFO full while both instances take a descriptor");

  // Build options, checked on the current value
  if (!ENCODER_EN) begin : g_no_encoder
    encoder_absent_quiet :
    assert property (disable iff (1'b0) !enc_desc_tready && !enc_in_tready && !enc_out0_tvalid &&
        !enc_out1_tvalid && enc_out0_tdata == '0 && enc_out1_tdata == '0 && !enc_out0_tlast &&
        !enc_out1_tlast && enc_out0_tuser == '0 && enc_out1_tuser == '0)
    else $error("enc_out or an encoder input active in a build without the encoder");
  end

  if (!SOFT_EN) begin : g_no_soft
    soft_absent_quiet :
    assert property (disable iff (1'b0) !soft_out_tvalid && soft_out_tdata == '0 && !soft_out_tlast)
    else $error("soft_out active in a build without soft output");
  end

endmodule
