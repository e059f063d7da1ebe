// APB bridge of the bonded block. paddr[13:12] selects a window, and paddr[11:0] passes on to the
// instances or to the shell registers as it is. Every instance-window access reaches both instances
// in the same cycle, and a write that a lane must not take reaches that lane as a read of the same
// address. A transfer completes with lane 0 or with the shell registers, through no register.
// Lane 1's answer is used only within its own transfer, kept if it comes early, and a broadcast or
// lane 1 window transfer that completes without it ends with PSLVERR.
module hv_bond_apb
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

    // Instances and shell registers
    hv_apb_if.requester lane0,
    hv_apb_if.requester lane1,
    hv_apb_if.requester shell,

    hv_bond_event_if.bridge events
);

  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned WINDOW_W = BOND_ADDR_W - APB_ADDR_W;

  localparam logic [INDEX_W-1:0] INDEX_CTRL = ADDR_CTRL[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_STATUS = ADDR_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = ADDR_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_ECC_INJECT = ADDR_ECC_INJECT[APB_ADDR_W-1:2];

  window_e window;
  logic [APB_ADDR_W-1:0] offset;
  logic [INDEX_W-1:0] index;
  logic instance_window;
  logic lane_register;
  logic [LANES-1:0] write_taken;
  logic refused;
  logic lanes_ored;
  logic [APB_DATA_W-1:0] lane_data;
  logic lane_error;
  logic lane1_needed;
  logic lane_access;
  logic lane1_selected;
  logic lane1_answered_q;
  logic lane1_error_q;
  logic [APB_DATA_W-1:0] lane1_data_q;
  logic lane1_answered;
  logic lane1_error;
  logic [APB_DATA_W-1:0] lane1_data;
  logic response_ready;
  logic response_error;
  logic [APB_DATA_W-1:0] response_data;

  // Window decode
  assign window = window_e'(paddr[BOND_ADDR_W-1-:WINDOW_W]);
  assign offset = paddr[APB_ADDR_W-1:0];
  assign index = offset[APB_ADDR_W-1:2];
  assign instance_window = window != WINDOW_SHELL;
  assign lane_register = index == INDEX_ECC_INJECT || index == INDEX_IRQ_STATUS;
  assign lanes_ored = index == INDEX_STATUS || index == INDEX_IRQ_STATUS;
  assign lane1_needed = window == WINDOW_BROADCAST || window == WINDOW_LANE1;

  // Lanes that take a write
  always_comb begin
    write_taken = '0;
    case (window)
      WINDOW_BROADCAST: write_taken = index == INDEX_ECC_INJECT ? '0 : '1;
      WINDOW_LANE0: write_taken[0] = lane_register;
      WINDOW_LANE1: write_taken[1] = lane_register;
      default: write_taken = '0;
    endcase
  end

  assign refused = pwrite && instance_window && write_taken == '0;

  // Instance links
  assign lane0.paddr = offset;
  assign lane0.psel = psel && instance_window;
  assign lane0.penable = penable && instance_window;
  assign lane0.pwrite = pwrite && write_taken[0];
  assign lane0.pwdata = pwdata;
  assign lane0.pstrb = pwrite && write_taken[0] ? pstrb : '0;
  assign lane0.pprot = pprot;

  assign lane1.paddr = offset;
  assign lane1.psel = psel && lane1_selected;
  assign lane1.penable = penable && lane1_selected;
  assign lane1.pwrite = pwrite && write_taken[1];
  assign lane1.pwdata = pwdata;
  assign lane1.pstrb = pwrite && write_taken[1] ? pstrb : '0;
  assign lane1.pprot = pprot;

  // Shell link
  assign shell.paddr = offset;
  assign shell.psel = psel && !instance_window;
  assign shell.penable = penable && !instance_window;
  assign shell.pwrite = pwrite;
  assign shell.pwdata = pwdata;
  assign shell.pstrb = pstrb;
  assign shell.pprot = pprot;

  // Lane 1 answering ahead of lane 0. Its answer is kept and lane 1 deselected from the next cycle
  // to the end of the transfer, so that it never takes the access twice. Before a fault the lanes
  // answer in the same cycle, and neither the register nor the deselection comes into play.
  assign lane_access = psel && penable && instance_window;
  assign lane1_selected = instance_window && !lane1_answered_q;
  assign lane1_answered = lane1_answered_q || lane1.pready;
  assign lane1_error = lane1_answered_q ? lane1_error_q : lane1.pslverr;
  assign lane1_data = lane1_answered_q ? lane1_data_q : lane1.prdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane1_answered_q <= 1'b0;
      lane1_error_q <= 1'b0;
    end else begin
      lane1_answered_q <= lane_access && !lane0.pready && lane1_answered;
      lane1_error_q <= lane1_error;
    end
  end

  always_ff @(posedge clk) lane1_data_q <= lane1_data;

  // Response of the instances. A transfer that needs lane 1's answer ends with PSLVERR when lane 1
  // has not answered it by the time lane 0 does.
  always_comb begin
    case (window)
      WINDOW_BROADCAST: begin
        lane_data  = lanes_ored ? lane0.prdata | lane1_data : lane0.prdata;
        lane_error = lane0.pslverr || lane1_error;
      end
      WINDOW_LANE1: begin
        lane_data  = lane1_data;
        lane_error = lane1_error;
      end
      default: begin
        lane_data  = lane0.prdata;
        lane_error = lane0.pslverr;
      end
    endcase
  end

  assign response_ready = instance_window ? lane0.pready : shell.pready;
  assign response_error = instance_window ?
      refused || lane_error || lane1_needed && !lane1_answered : shell.pslverr;
  assign response_data = instance_window ? lane_data : shell.prdata;

  // Both completers already hold pready low in reset. A refused write leaves the lanes reading, so
  // their read data is dropped here.
  assign pready = response_ready;
  assign pslverr = pready && response_error;
  assign prdata = pready && !response_error ? response_data : '0;

  // Broadcast CTRL write with CLEAR_COUNTERS, in the cycle the instances clear theirs
  assign events.clear_counters = psel && penable && lane0.pready && pwrite &&
      window == WINDOW_BROADCAST && index == INDEX_CTRL && pstrb[0] &&
      pwdata[CTRL_CLEAR_COUNTERS_BIT];

endmodule
