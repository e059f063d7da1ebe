// hv_bond_enc_out with flat ports, for synthesis alone: a top's interface ports would take the
// interface's default widths
module hv_bond_enc_out_alone
  import hv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    coded_tvalid,
    output logic                    coded_tready,
    input  logic [SLOT_SYMBOLS-1:0] coded_tdata,
    input  logic                    coded_tlast,
    input  logic [  ENC_USER_W-1:0] coded_tuser,
    input  logic                    take,
    output logic                    room,
    output logic                    port_tvalid,
    input  logic                    port_tready,
    output logic [SLOT_SYMBOLS-1:0] port_tdata,
    output logic                    port_tlast,
    output logic [  ENC_USER_W-1:0] port_tuser
);

  hv_stream_if #(
      .DATA_W(SLOT_SYMBOLS),
      .USER_W(ENC_USER_W)
  ) coded ();
  hv_stream_if #(
      .DATA_W(SLOT_SYMBOLS),
      .USER_W(ENC_USER_W)
  ) port ();

  assign coded.tvalid = coded_tvalid;
  assign coded_tready = coded.tready;
  assign coded.tdata  = coded_tdata;
  assign coded.tlast  = coded_tlast;
  assign coded.tuser  = coded_tuser;

  hv_bond_enc_out enc_out (
      .clk  (clk),
      .rst_n(rst_n),
      .coded(coded),
      .take (take),
      .room (room),
      .port (port)
  );

  assign port_tvalid = port.tvalid;
  assign port.tready = port_tready;
  assign port_tdata  = port.tdata;
  assign port_tlast  = port.tlast;
  assign port_tuser  = port.tuser;

endmodule
