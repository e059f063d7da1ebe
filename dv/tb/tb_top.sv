// Top-level testbench of Helvellyn-FEC
module tb_top
  import hv_pkg::*;
  import tb_pkg::*;
#(
    parameter bit ENCODER_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit SHORTENING_EN = 1'b1,
    parameter bit SOFT_EN = 1'b1,
    parameter bit ECC_EN = 1'b1
);

  // The classes live in this module rather than in tb_pkg because the hierarchical Verilator build
  // elaborates every package again for each stage block, and refuses timing controls there.
  `include "tb_classes.svh"

  logic clk;

  tb_fec_if bus (.clk(clk));

  hv_fec_top #(
      .ENCODER_EN(ENCODER_EN),
      .STATS_EN(STATS_EN),
      .SHORTENING_EN(SHORTENING_EN),
      .SOFT_EN(SOFT_EN),
      .ECC_EN(ECC_EN)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .irq(bus.irq),
      .dec_desc_tvalid(bus.dec_desc_tvalid),
      .dec_desc_tready(bus.dec_desc_tready),
      .dec_desc_tdata(bus.dec_desc_tdata),
      .llr_tvalid(bus.llr_tvalid),
      .llr_tready(bus.llr_tready),
      .llr_tdata(bus.llr_tdata),
      .llr_tlast(bus.llr_tlast),
      .dec_out_tvalid(bus.dec_out_tvalid),
      .dec_out_tready(bus.dec_out_tready),
      .dec_out_tdata(bus.dec_out_tdata),
      .dec_out_tlast(bus.dec_out_tlast),
      .dec_out_tuser(bus.dec_out_tuser),
      .soft_out_tvalid(bus.soft_out_tvalid),
      .soft_out_tready(bus.soft_out_tready),
      .soft_out_tdata(bus.soft_out_tdata),
      .soft_out_tlast(bus.soft_out_tlast),
      .enc_desc_tvalid(bus.enc_desc_tvalid),
      .enc_desc_tready(bus.enc_desc_tready),
      .enc_desc_tdata(bus.enc_desc_tdata),
      .enc_in_tvalid(bus.enc_in_tvalid),
      .enc_in_tready(bus.enc_in_tready),
      .enc_in_tdata(bus.enc_in_tdata),
      .enc_in_tlast(bus.enc_in_tlast),
      .enc_out_tvalid(bus.enc_out_tvalid),
      .enc_out_tready(bus.enc_out_tready),
      .enc_out_tdata(bus.enc_out_tdata),
      .enc_out_tlast(bus.enc_out_tlast),
      .enc_out_tuser(bus.enc_out_tuser)
  );

  // The synthesized netlist has no net of that name, and the latency checks that use it are off in
  // the tests run on it
`ifdef HV_NETLIST
  assign bus.advance = 1'b1;
`else
  assign bus.advance = dut.advance;
`endif

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Port rules of the specification
  logic [8:0] handshakes;
  assign handshakes = {
    bus.dec_desc_tready,
    bus.llr_tready,
    bus.enc_desc_tready,
    bus.enc_in_tready,
    bus.dec_out_tvalid,
    bus.soft_out_tvalid,
    bus.enc_out_tvalid,
    bus.pready,
    bus.irq
  };

  // verilog_format: off
  default disable iff (!$sampled(bus.rst_n));
  // verilog_format: on

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !bus.rst_n |-> handshakes == '0)
  else failed("a tready, tvalid, pready or irq output is not low in reset");

  known_controls :
  assert property (@(posedge clk) !$isunknown({handshakes, bus.pslverr, bus.soft_out_tlast}))
  else failed("a control output is unknown");

  soft_out_tlast_idle :
  assert property (@(posedge clk) !bus.soft_out_tvalid |-> !bus.soft_out_tlast)
  else failed("soft_out_tlast high without soft_out_tvalid");

  dec_out_held :
  assert property (@(posedge clk) bus.dec_out_tvalid && !bus.dec_out_tready |=> bus.dec_out_tvalid
      && $stable(
      {bus.dec_out_tdata, bus.dec_out_tlast, bus.dec_out_tuser}
  ))
  else failed("dec_out changed before its transfer");

  soft_out_held :
  assert property (@(posedge clk) bus.soft_out_tvalid && !bus.soft_out_tready |=>
      bus.soft_out_tvalid && $stable(
      {bus.soft_out_tdata, bus.soft_out_tlast}
  ))
  else failed("soft_out changed before its transfer");

  enc_out_held :
  assert property (@(posedge clk) bus.enc_out_tvalid && !bus.enc_out_tready |=> bus.enc_out_tvalid
      && $stable(
      {bus.enc_out_tdata, bus.enc_out_tlast, bus.enc_out_tuser}
  ))
  else failed("enc_out changed before its transfer");

  dec_out_known :
  assert property (@(posedge clk) bus.dec_out_tvalid |-> !$isunknown(
      {bus.dec_out_tdata, bus.dec_out_tlast, bus.dec_out_tuser}
  ))
  else failed("dec_out payload unknown");

  soft_out_known :
  assert property (@(posedge clk) bus.soft_out_tvalid |-> !$isunknown(
      {bus.soft_out_tdata, bus.soft_out_tlast}
  ))
  else failed("soft_out payload unknown");

  enc_out_known :
  assert property (@(posedge clk) bus.enc_out_tvalid |-> !$isunknown(
      {bus.enc_out_tdata, bus.enc_out_tlast, bus.enc_out_tuser}
  ))
  else failed("enc_out payload unknown");

  prdata_known :
  assert property (@(posedge clk) bus.psel && bus.penable && bus.pready && !bus.pwrite |->
      !$isunknown(
      bus.prdata
  ))
  else failed("prdata unknown");

  // Tied-off encoder ports, while the testbench offers a descriptor and a beat on them
  if (!ENCODER_EN) begin : g_no_encoder
    encoder_tied_off :
    assert property (@(posedge clk) disable iff (1'b0) {
      bus.enc_desc_tready, bus.enc_in_tready, bus.enc_out_tvalid
    } == '0 && {
      bus.enc_out_tdata, bus.enc_out_tlast, bus.enc_out_tuser
    } == '0)
    else failed("an output of the absent encoder is not low");
  end

  // Without the soft output the stream stays zero while the testbench drives its tready at random
  if (!SOFT_EN) begin : g_no_soft
    soft_tied_off :
    assert property (@(posedge clk) disable iff (1'b0) {
      bus.soft_out_tvalid, bus.soft_out_tdata, bus.soft_out_tlast
    } == '0)
    else failed("an output of the absent soft output is not low");
  end

  function automatic void failed(string message);
    assertion_failures++;
    $display("ERROR time %0t: assertion: %s", $time, message);
  endfunction

  initial begin
    tb_gate_tests tests;
    tests = new(bus);
    tests.has_encoder = ENCODER_EN;
    tests.has_statistics = STATS_EN;
    tests.has_shortening = SHORTENING_EN;
    tests.has_soft = SOFT_EN;
    tests.has_ecc = ECC_EN;
    tests.run();
    $finish;
  end
endmodule
