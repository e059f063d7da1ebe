// Assertions on the APB bridge of the bonded block: windows, lane writes, refusals, lane 1's answers
// and protocol
module hv_bond_apb_checker
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    localparam int unsigned INDEX_W = APB_ADDR_W - 2,
    // Links in the order lane 0, lane 1, shell
    localparam int unsigned LINKS   = LANES + 1
) (
    input logic clk,
    input logic rst_n,

    // APB4 of the bonded block
    input logic [BOND_ADDR_W-1:0] paddr,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic [ APB_DATA_W-1:0] prdata,
    input logic                   pready,
    input logic                   pslverr,

    // Links to the instances and the shell registers
    input logic [LINKS-1:0][APB_ADDR_W-1:0] link_paddr,
    input logic [LINKS-1:0]                 link_psel,
    input logic [LINKS-1:0]                 link_penable,
    input logic [LINKS-1:0]                 link_pwrite,
    input logic [LINKS-1:0][APB_DATA_W-1:0] link_pwdata,
    input logic [LINKS-1:0][           3:0] link_pstrb,
    input logic [LINKS-1:0]                 link_pready,
    input logic [LINKS-1:0][APB_DATA_W-1:0] link_prdata,
    input logic [LINKS-1:0]                 link_pslverr,

    input logic clear_counters
);

  localparam int unsigned SHELL_LINK = LANES;
  localparam int unsigned LANE0 = 0;
  localparam int unsigned LANE1 = 1;

  localparam logic [INDEX_W-1:0] INDEX_CTRL = ADDR_CTRL[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_STATUS = ADDR_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_IRQ_STATUS = ADDR_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] INDEX_ECC_INJECT = ADDR_ECC_INJECT[APB_ADDR_W-1:2];

  logic [1:0] window;
  logic [INDEX_W-1:0] index;
  logic shell_access;
  logic instance_access;
  logic lane_window_register;
  logic broadcast_write;
  logic [LANES-1:0] lane_window_write;
  logic refused_write;
  logic completes;
  logic clear_write;
  logic lane_access;
  logic lane1_needed;
  logic lane1_answer;
  logic lane1_kept_q;
  logic [APB_DATA_W-1:0] kept_data_q;
  logic kept_error_q;
  logic lane1_answered;
  logic [APB_DATA_W-1:0] lane1_data;
  logic lane1_error;
  logic expected_error;
  logic [APB_DATA_W-1:0] expected_data;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Decode of the port, from the address windows
  assign window = paddr[BOND_ADDR_W-1-:2];
  assign index = paddr[APB_ADDR_W-1:2];
  assign shell_access = psel && window == WINDOW_SHELL;
  assign instance_access = psel && window != WINDOW_SHELL;
  assign lane_window_register = index == INDEX_ECC_INJECT || index == INDEX_IRQ_STATUS;
  assign broadcast_write = psel && pwrite && window == WINDOW_BROADCAST && index != INDEX_ECC_INJECT;
  assign lane_window_write[LANE0] = psel && pwrite && window == WINDOW_LANE0 && lane_window_register;
  assign lane_window_write[LANE1] = psel && pwrite && window == WINDOW_LANE1 && lane_window_register;
  assign refused_write = instance_access && pwrite && !broadcast_write && lane_window_write == '0;
  assign completes = psel && penable && pready;
  assign clear_write = psel && penable && pwrite && window == WINDOW_BROADCAST &&
      index == INDEX_CTRL && pstrb[0] && pwdata[CTRL_CLEAR_COUNTERS_BIT];

  // Lane 1's answer to the transfer in progress: pready in an access phase of its link, in this
  // cycle or kept from an earlier cycle of the same transfer. It is kept only from a cycle in which
  // lane 0 is not ready, which is a difference of the lockstep check's APB group.
  assign lane_access = instance_access && penable;
  assign lane1_needed = window == WINDOW_BROADCAST || window == WINDOW_LANE1;
  assign lane1_answer = link_psel[LANE1] && link_penable[LANE1] && link_pready[LANE1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane1_kept_q <= 1'b0;
    end else if (lane_access && !link_pready[LANE0] && lane1_answer) begin
      lane1_kept_q <= 1'b1;
      kept_data_q  <= link_prdata[LANE1];
      kept_error_q <= link_pslverr[LANE1];
    end else if (!lane_access || link_pready[LANE0]) begin
      lane1_kept_q <= 1'b0;
    end
  end

  assign lane1_answered = lane1_kept_q || lane1_answer;
  assign lane1_data = lane1_kept_q ? kept_data_q : link_prdata[LANE1];
  assign lane1_error = lane1_kept_q ? kept_error_q : link_pslverr[LANE1];

  // Response of a completing instance-window transfer, from the address windows
  always_comb begin
    expected_error = refused_write;
    expected_data  = link_prdata[LANE0];
    if (window != WINDOW_LANE1) expected_error |= link_pslverr[LANE0];
    if (lane1_needed) expected_error |= !lane1_answered || lane1_error;
    if (window == WINDOW_LANE1) expected_data = lane1_data;
    if (window == WINDOW_BROADCAST && (index == INDEX_STATUS || index == INDEX_IRQ_STATUS)) begin
      expected_data |= lane1_data;
    end
    if (pwrite || expected_error) expected_data = '0;
  end

  // Reset outputs
  reset_outputs_low :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !pready && !pslverr && prdata == '0 && !clear_counters)
  else $error("APB output or clear active in reset");

  // Port response
  ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  error_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  error_reads_zero :
  assert property (pslverr |-> prdata == '0)
  else $error("error response with read data");

  read_data_only_on_read :
  assert property (prdata != '0 |-> pready && !pwrite)
  else $error("prdata nonzero outside a completing read");

  // Completion never waits on lane 1
  instance_completes_with_lane0 :
  assert property (psel && penable && window != WINDOW_SHELL |-> pready == link_pready[LANE0])
  else $error("instance-window transfer not completing with lane 0");

  shell_completes_with_registers :
  assert property (psel && penable && window == WINDOW_SHELL |-> pready == link_pready[SHELL_LINK])
  else $error("shell transfer not completing with the shell registers");

  // Selection: both lanes together for instance windows, until lane 1 has answered alone, and the
  // shell alone for its window
  lanes_together :
  assert property (link_psel[LANE1] == (link_psel[LANE0] && !lane1_kept_q) &&
      link_penable[LANE1] == (link_penable[LANE0] && !lane1_kept_q) &&
      (!link_psel[LANE1] || link_paddr[LANE0] == link_paddr[LANE1]))
  else $error("lanes selected apart");

  lanes_follow_port :
  assert property (link_psel[LANE0] == instance_access &&
      link_penable[LANE0] == (penable && instance_access))
  else $error("lane links do not follow the instance windows");

  lane_offset :
  assert property (instance_access |-> link_paddr[LANE0] == paddr[APB_ADDR_W-1:0])
  else $error("lane link offset differs from the port");

  shell_follows_port :
  assert property (link_psel[SHELL_LINK] == shell_access &&
      link_penable[SHELL_LINK] == (penable && shell_access))
  else $error("shell link does not follow the shell window");

  shell_request :
  assert property (shell_access |-> link_paddr[SHELL_LINK] == paddr[APB_ADDR_W-1:0] &&
      link_pwrite[SHELL_LINK] == pwrite)
  else $error("shell link request differs from the port");

  // Writes reach the lanes that take them and no other
  broadcast_write_both :
  assert property (broadcast_write |-> link_pwrite[LANES-1:0] == '1)
  else $error("broadcast write not taken by both lanes");

  lane0_window_write_one :
  assert property (lane_window_write[LANE0] |-> link_pwrite[LANES-1:0] == 2'b01)
  else $error("lane 0 window write reaches lanes %b", link_pwrite[LANES-1:0]);

  lane1_window_write_one :
  assert property (lane_window_write[LANE1] |-> link_pwrite[LANES-1:0] == 2'b10)
  else $error("lane 1 window write reaches lanes %b", link_pwrite[LANES-1:0]);

  refused_write_reads :
  assert property (refused_write |-> link_pwrite[LANES-1:0] == '0)
  else $error("refused write reaches a lane as a write");

  read_stays_read :
  assert property (psel && !pwrite |-> link_pwrite[LANES-1:0] == '0)
  else $error("read reaches a lane as a write");

  refused_write_errors :
  assert property (refused_write && completes |-> pslverr)
  else $error("refused write completed without PSLVERR");

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    no_strobes_on_read :
    assert property (link_psel[l] && !link_pwrite[l] |-> link_pstrb[l] == '0)
    else $error("lane %0d read with write strobes", l);

    lane_write_as_port :
    assert property (link_psel[l] && link_pwrite[l] |->
        link_pwdata[l] == pwdata && link_pstrb[l] == pstrb)
    else $error("lane %0d write data differs from the port", l);
  end

  // Lane 1's answer: used only within its transfer, PSLVERR without it
  error_rule :
  assert property (completes && window != WINDOW_SHELL |-> pslverr == expected_error)
  else $error("pslverr %b, expected %b", $sampled(pslverr), $sampled(expected_error));

  unanswered_errors :
  assert property (completes && lane1_needed && !lane1_answered |-> pslverr && prdata == '0)
  else $error("transfer needing lane 1 completed without its answer and without PSLVERR");

  lane1_data_only_answered :
  assert property (completes && !pwrite && !pslverr && window == WINDOW_LANE1 |-> lane1_answered)
  else $error("lane 1 window read returned data that lane 1 did not answer");

  read_data_rule :
  assert property (completes && window != WINDOW_SHELL && !pslverr |-> prdata == expected_data)
  else $error("prdata 0x%08h, expected 0x%08h", $sampled(prdata), $sampled(expected_data));

  // APB protocol on the links. The bridge ends an instance-window transfer with lane 0, so both
  // lane links hold their access until lane 0 is ready, lane 1's only until it answers. pwdata is
  // checked only on writes, because APB4 leaves it free during a read and the bridge passes it on.
  for (genvar k = 0; k < LINKS; k++) begin : g_link
    logic leader_ready;
    if (k == SHELL_LINK) begin : g_shell
      assign leader_ready = link_pready[SHELL_LINK];
    end else if (k == LANE1) begin : g_lane1
      assign leader_ready = link_pready[LANE0] || link_pready[LANE1];
    end else begin : g_lane0
      assign leader_ready = link_pready[LANE0];
    end

    enable_with_select :
    assert property (link_penable[k] |-> link_psel[k])
    else $error("link %0d penable without psel", k);

    setup_then_access :
    assert property (link_psel[k] && !link_penable[k] |=> link_psel[k] && link_penable[k] &&
        $stable(
        {link_paddr[k], link_pwrite[k], link_pstrb[k]}
    ) && (!link_pwrite[k] || $stable(
        link_pwdata[k]
    )))
    else $error("link %0d setup phase not followed by its access phase", k);

    access_held_until_ready :
    assert property (link_psel[k] && link_penable[k] && !leader_ready |=> link_psel[k] &&
        link_penable[k] && $stable(
        {link_paddr[k], link_pwrite[k], link_pstrb[k]}
    ) && (!link_pwrite[k] || $stable(
        link_pwdata[k]
    )))
    else $error("link %0d access phase dropped before ready", k);
  end

  // CLEAR_COUNTERS with lane 0's completion of a broadcast CTRL write
  clear_on_ctrl_write :
  assert property (clear_counters == (clear_write && link_pready[LANE0]))
  else $error("clear_counters does not match a completing broadcast CTRL write");

endmodule
