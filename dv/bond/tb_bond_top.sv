// Top-level testbench of the bonded block
module tb_bond_top
  import hv_pkg::*;
  import tb_pkg::*;
  import tb_bond_pkg::*;
#(
    parameter bit ENCODER_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit SHORTENING_EN = 1'b1,
    parameter bit SOFT_EN = 1'b1,
    parameter bit ECC_EN = 1'b1
);

  // The classes live in this module for the same reason as in tb_top: a hierarchical Verilator
  // build elaborates every package again for each block, and refuses timing controls there.
  `include "tb_bond_classes.svh"

  logic clk;

  // Each lane seen as one instance: lane 0's view also carries APB, the descriptors and the
  // treadys of the pair streams, and lane 1's view gets copies of the shared outputs
  tb_fec_if lane0 (.clk(clk));
  tb_fec_if lane1 (.clk(clk));
  tb_bond_if bond (.clk(clk));

  hv_fec_bond #(
      .ENCODER_EN(ENCODER_EN),
      .STATS_EN(STATS_EN),
      .SHORTENING_EN(SHORTENING_EN),
      .SOFT_EN(SOFT_EN),
      .ECC_EN(ECC_EN)
  ) dut (
      .clk(clk),
      .rst_n(lane0.rst_n),
      .paddr({bond.window, lane0.paddr}),
      .psel(lane0.psel),
      .penable(lane0.penable),
      .pwrite(lane0.pwrite),
      .pwdata(lane0.pwdata),
      .pstrb(lane0.pstrb),
      .pprot(lane0.pprot),
      .prdata(lane0.prdata),
      .pready(lane0.pready),
      .pslverr(lane0.pslverr),
      .irq(lane0.irq),
      .dec_desc_tvalid(lane0.dec_desc_tvalid),
      .dec_desc_tready(lane0.dec_desc_tready),
      .dec_desc_tdata(lane0.dec_desc_tdata),
      .llr0_tvalid(lane0.llr_tvalid),
      .llr0_tready(lane0.llr_tready),
      .llr0_tdata(lane0.llr_tdata),
      .llr0_tlast(lane0.llr_tlast),
      .llr1_tvalid(lane1.llr_tvalid),
      .llr1_tready(lane1.llr_tready),
      .llr1_tdata(lane1.llr_tdata),
      .llr1_tlast(lane1.llr_tlast),
      .dec_out_tvalid(bond.dec_out_tvalid),
      .dec_out_tready(lane0.dec_out_tready),
      .dec_out_tdata(bond.dec_out_tdata),
      .dec_out_tlast(bond.dec_out_tlast),
      .dec_out_tuser(bond.dec_out_tuser),
      .soft_out_tvalid(bond.soft_out_tvalid),
      .soft_out_tready(lane0.soft_out_tready),
      .soft_out_tdata(bond.soft_out_tdata),
      .soft_out_tlast(bond.soft_out_tlast),
      .enc_desc_tvalid(lane0.enc_desc_tvalid),
      .enc_desc_tready(lane0.enc_desc_tready),
      .enc_desc_tdata(lane0.enc_desc_tdata),
      .enc_in_tvalid(lane0.enc_in_tvalid),
      .enc_in_tready(bond.enc_in_tready),
      .enc_in_tdata({lane1.enc_in_tdata, lane0.enc_in_tdata}),
      .enc_in_tlast(lane0.enc_in_tlast),
      .enc_out0_tvalid(lane0.enc_out_tvalid),
      .enc_out0_tready(lane0.enc_out_tready),
      .enc_out0_tdata(lane0.enc_out_tdata),
      .enc_out0_tlast(lane0.enc_out_tlast),
      .enc_out0_tuser(lane0.enc_out_tuser),
      .enc_out1_tvalid(lane1.enc_out_tvalid),
      .enc_out1_tready(lane1.enc_out_tready),
      .enc_out1_tdata(lane1.enc_out_tdata),
      .enc_out1_tlast(lane1.enc_out_tlast),
      .enc_out1_tuser(lane1.enc_out_tuser)
  );

`ifdef VERILATOR
  // Each instance's model sees a clock edge while the models settle at time 0, before the
  // environment drives rst_n, so reset is held from the start to keep its checkers quiet there
  initial lane0.rst_n = 1'b0;
`endif

  // Lane views of the shared ports
  assign lane1.rst_n = lane0.rst_n;
  assign lane1.dec_desc_tready = lane0.dec_desc_tready;
  assign lane1.enc_desc_tready = lane0.enc_desc_tready;
  assign lane0.enc_in_tready = bond.enc_in_tready;
  assign lane1.enc_in_tready = bond.enc_in_tready;
  assign lane0.dec_out_tvalid = bond.dec_out_tvalid;
  assign lane1.dec_out_tvalid = bond.dec_out_tvalid;
  assign lane0.dec_out_tlast = bond.dec_out_tlast;
  assign lane1.dec_out_tlast = bond.dec_out_tlast;
  assign lane0.dec_out_tdata = bond.dec_out_tdata[BEAT_W-1:0];
  assign lane1.dec_out_tdata = bond.dec_out_tdata[2*BEAT_W-1:BEAT_W];
  assign lane0.dec_out_tuser = bond.dec_out_tuser[DEC_USER_W-1:0];
  assign lane1.dec_out_tuser = bond.dec_out_tuser[2*DEC_USER_W-1:DEC_USER_W];
  assign lane0.soft_out_tvalid = bond.soft_out_tvalid;
  assign lane1.soft_out_tvalid = bond.soft_out_tvalid;
  assign lane0.soft_out_tlast = bond.soft_out_tlast;
  assign lane1.soft_out_tlast = bond.soft_out_tlast;
  assign lane0.soft_out_tdata = bond.soft_out_tdata[SOFT_BEAT_W-1:0];
  assign lane1.soft_out_tdata = bond.soft_out_tdata[2*SOFT_BEAT_W-1:SOFT_BEAT_W];

  // Inside the instances
  assign bond.lane_llr_tvalid = {dut.u_lane1.llr_tvalid, dut.u_lane0.llr_tvalid};
  assign bond.lane_llr_tready = {dut.u_lane1.llr_tready, dut.u_lane0.llr_tready};
  assign bond.lane_llr_tlast = {dut.u_lane1.llr_tlast, dut.u_lane0.llr_tlast};
  assign bond.lane_irq = {dut.u_lane1.irq, dut.u_lane0.irq};
`ifdef VERILATOR
  // The instances are hierarchical blocks in Verilator, so a tap bound into each hands over its
  // advance. The advance is a register, so the copy taken at the falling edge is the value that
  // the next rising edge samples.
  import "DPI-C" function bit tb_bond_advance_get(input int lane);
  always @(negedge clk) bond.lane_advance <= {tb_bond_advance_get(1), tb_bond_advance_get(0)};
`else
  assign bond.lane_advance = {dut.u_lane1.advance, dut.u_lane0.advance};
`endif
`ifdef HV_NETLIST
  // The shell's netlist keeps no name of the status merge's counts
  assign bond.owed_pairs = '0;
  assign bond.flag_pairs = '0;
`else
  assign bond.owed_pairs = {
    dut.u_status.g_lane[1].owed_count_q, dut.u_status.g_lane[0].owed_count_q
  };
  assign bond.flag_pairs = {
    dut.u_status.g_lane[1].flag_fifo.count, dut.u_status.g_lane[0].flag_fifo.count
  };
`endif

  always @(bond.force_lane1_dec_out_tready)
    if (bond.force_lane1_dec_out_tready) force dut.u_lane1.dec_out_tready = 1'b0;
    else release dut.u_lane1.dec_out_tready;

  always @(bond.force_lane1_llr_tvalid)
    if (bond.force_lane1_llr_tvalid) force dut.u_lane1.llr_tvalid = 1'b0;
    else release dut.u_lane1.llr_tvalid;

  always @(bond.force_lane1_psel)
    if (bond.force_lane1_psel) force dut.u_lane1.psel = 1'b0;
    else release dut.u_lane1.psel;

  always @(bond.force_lane1_pready)
    if (bond.force_lane1_pready) force dut.u_lane1.pready = 1'b0;
    else release dut.u_lane1.pready;

  assign lane0.advance = bond.lane_advance[0];
  assign lane1.advance = bond.lane_advance[1];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Port rules of the specification
  logic [13:0] handshakes;
  assign handshakes = {
    lane0.dec_desc_tready,
    lane0.llr_tready,
    lane1.llr_tready,
    lane0.enc_desc_tready,
    bond.enc_in_tready,
    bond.dec_out_tvalid,
    bond.soft_out_tvalid,
    lane0.enc_out_tvalid,
    lane1.enc_out_tvalid,
    lane0.pready,
    lane0.irq,
    bond.dec_out_tlast,
    bond.soft_out_tlast,
    lane0.enc_out_tlast | lane1.enc_out_tlast
  };

  // verilog_format: off
  default disable iff (!$sampled(lane0.rst_n));
  // verilog_format: on

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !lane0.rst_n |-> handshakes == '0)
  else failed("a tready, tvalid, tlast, pready or irq output is not low in reset");

  known_controls :
  assert property (@(posedge clk) !$isunknown(
      {handshakes, lane0.pslverr, lane0.enc_out_tlast, lane1.enc_out_tlast}
  ))
  else failed("a control output is unknown");

  tlast_idle :
  assert property (@(posedge clk) {
    !bond.dec_out_tvalid && bond.dec_out_tlast,
    !bond.soft_out_tvalid && bond.soft_out_tlast,
    !lane0.enc_out_tvalid && lane0.enc_out_tlast,
    !lane1.enc_out_tvalid && lane1.enc_out_tlast
  } == '0)
  else failed("a tlast output is high without its tvalid");

  dec_out_held :
  assert property (@(posedge clk) bond.dec_out_tvalid && !lane0.dec_out_tready |=>
      bond.dec_out_tvalid && $stable(
      {bond.dec_out_tdata, bond.dec_out_tlast, bond.dec_out_tuser}
  ))
  else failed("dec_out changed before its transfer");

  soft_out_held :
  assert property (@(posedge clk) bond.soft_out_tvalid && !lane0.soft_out_tready |=>
      bond.soft_out_tvalid && $stable(
      {bond.soft_out_tdata, bond.soft_out_tlast}
  ))
  else failed("soft_out changed before its transfer");

  enc_out0_held :
  assert property (@(posedge clk) lane0.enc_out_tvalid && !lane0.enc_out_tready |=>
      lane0.enc_out_tvalid && $stable(
      {lane0.enc_out_tdata, lane0.enc_out_tlast, lane0.enc_out_tuser}
  ))
  else failed("enc_out0 changed before its transfer");

  enc_out1_held :
  assert property (@(posedge clk) lane1.enc_out_tvalid && !lane1.enc_out_tready |=>
      lane1.enc_out_tvalid && $stable(
      {lane1.enc_out_tdata, lane1.enc_out_tlast, lane1.enc_out_tuser}
  ))
  else failed("enc_out1 changed before its transfer");

  payload_known :
  assert property (@(posedge clk) !$isunknown(
      {
        bond.dec_out_tvalid ? {bond.dec_out_tdata, bond.dec_out_tuser} : '0,
        bond.soft_out_tvalid ? bond.soft_out_tdata : '0,
        lane0.enc_out_tvalid ? {lane0.enc_out_tdata, lane0.enc_out_tuser} : '0,
        lane1.enc_out_tvalid ? {lane1.enc_out_tdata, lane1.enc_out_tuser} : '0
      }
  ))
  else failed("an output payload is unknown while its tvalid is high");

  prdata_known :
  assert property (@(posedge clk) lane0.psel && lane0.penable && lane0.pready && !lane0.pwrite |->
      !$isunknown(
      lane0.prdata
  ))
  else failed("prdata unknown");

  // The testbench drives the shared streams from a component per lane, kept in step. Without the
  // encoder only lane 0's view offers a beat on enc_in.
  lanes_in_step :
  assert property (@(posedge clk) {
    lane0.dec_out_tready,
    lane0.soft_out_tready,
    ENCODER_EN && lane0.enc_in_tvalid,
    ENCODER_EN && lane0.enc_in_tlast
  } === {
    lane1.dec_out_tready,
    lane1.soft_out_tready,
    ENCODER_EN && lane1.enc_in_tvalid,
    ENCODER_EN && lane1.enc_in_tlast
  })
  else failed("testbench: the lane components of a shared stream are out of step");

  // Tied-off encoder ports, while the testbench offers a descriptor and a beat on them
  if (!ENCODER_EN) begin : g_no_encoder
    encoder_tied_off :
    assert property (@(posedge clk) disable iff (1'b0) {
      lane0.enc_desc_tready, bond.enc_in_tready, lane0.enc_out_tvalid, lane1.enc_out_tvalid
    } == '0 && {
      lane0.enc_out_tdata,
      lane0.enc_out_tlast,
      lane0.enc_out_tuser,
      lane1.enc_out_tdata,
      lane1.enc_out_tlast,
      lane1.enc_out_tuser
    } == '0)
    else failed("an output of the absent encoder is not low");
  end

  if (!SOFT_EN) begin : g_no_soft
    soft_tied_off :
    assert property (@(posedge clk) disable iff (1'b0) {
      bond.soft_out_tvalid, bond.soft_out_tdata, bond.soft_out_tlast
    } == '0)
    else failed("an output of the absent soft output is not low");
  end

  function automatic void failed(string message);
    assertion_failures++;
    $display("ERROR time %0t: assertion: %s", $time, message);
  endfunction

  initial begin
    tb_bond_reg_tests tests;
    bond.window = '0;
    bond.force_lane1_dec_out_tready = 1'b0;
    bond.force_lane1_llr_tvalid = 1'b0;
    bond.force_lane1_psel = 1'b0;
    bond.force_lane1_pready = 1'b0;
    bond.clear_pair_slots = 1'b0;
    tests = new(lane0, lane1, bond);
    tests.has_encoder = ENCODER_EN;
    tests.has_statistics = STATS_EN;
    tests.has_shortening = SHORTENING_EN;
    tests.has_soft = SOFT_EN;
    tests.has_ecc = ECC_EN;
    tests.run();
    $finish;
  end
endmodule
