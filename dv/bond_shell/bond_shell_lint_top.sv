// Flat-port wrapper around the bridge, the shell registers and the lockstep check, for a lint run
// of the shell units alone
module bond_shell_lint_top
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter bit STATS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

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

    input  lane_control_t [LANES-1:0] control,
    input  lane_flags_t   [LANES-1:0] written,
    input  logic          [LANES-1:0] lane_irq,
    output logic                      irq
);

  hv_apb_if lane0 ();
  hv_apb_if lane1 ();
  hv_apb_if shell ();
  hv_bond_event_if events ();

  assign lane_paddr = {lane1.paddr, lane0.paddr};
  assign lane_psel = {lane1.psel, lane0.psel};
  assign lane_penable = {lane1.penable, lane0.penable};
  assign lane_pwrite = {lane1.pwrite, lane0.pwrite};
  assign lane_pwdata = {lane1.pwdata, lane0.pwdata};
  assign lane_pstrb = {lane1.pstrb, lane0.pstrb};
  assign lane_pprot = {lane1.pprot, lane0.pprot};
  assign lane0.prdata = lane_prdata[0];
  assign lane0.pready = lane_pready[0];
  assign lane0.pslverr = lane_pslverr[0];
  assign lane1.prdata = lane_prdata[1];
  assign lane1.pready = lane_pready[1];
  assign lane1.pslverr = lane_pslverr[1];
  assign events.written = written;

  hv_bond_apb u_apb (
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
      .lane0(lane0),
      .lane1(lane1),
      .shell(shell),
      .events(events)
  );

  hv_bond_regs #(
      .STATS_EN(STATS_EN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(shell),
      .events(events),
      .lane_irq(lane_irq),
      .irq(irq)
  );

  hv_bond_lockstep u_lockstep (
      .clk(clk),
      .rst_n(rst_n),
      .control(control),
      .events(events)
  );

endmodule
