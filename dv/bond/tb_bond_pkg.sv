// Constants and model imports of the bonded block's testbench
package tb_bond_pkg;
  import hv_pkg::*;

  localparam int unsigned LANES = hv_bond_pkg::LANES;
  localparam int unsigned BOND_ADDR_W = hv_bond_pkg::BOND_ADDR_W;
  localparam int unsigned BOND_DEC_USER_W = hv_bond_pkg::BOND_DEC_USER_W;

  // Window bases of the 14-bit APB address
  localparam logic [BOND_ADDR_W-1:0] WINDOW_BROADCAST = 14'h0000;
  localparam logic [BOND_ADDR_W-1:0] WINDOW_LANE0 = 14'h1000;
  localparam logic [BOND_ADDR_W-1:0] WINDOW_LANE1 = 14'h2000;
  localparam logic [BOND_ADDR_W-1:0] WINDOW_SHELL = 14'h3000;

  // Shell registers at their full address
  localparam logic [BOND_ADDR_W-1:0] ADDR_SHELL_STATUS = WINDOW_SHELL | BOND_ADDR_W'(hv_bond_pkg::SHELL_STATUS);
  localparam logic [BOND_ADDR_W-1:0] ADDR_SHELL_FAULT = WINDOW_SHELL | BOND_ADDR_W'(hv_bond_pkg::SHELL_FAULT);
  localparam logic [BOND_ADDR_W-1:0] ADDR_SHELL_IRQ_STATUS =
      WINDOW_SHELL | BOND_ADDR_W'(hv_bond_pkg::SHELL_IRQ_STATUS);
  localparam logic [BOND_ADDR_W-1:0] ADDR_SHELL_IRQ_ENABLE =
      WINDOW_SHELL | BOND_ADDR_W'(hv_bond_pkg::SHELL_IRQ_ENABLE);
  localparam logic [BOND_ADDR_W-1:0] ADDR_SHELL_LANE0_EARLY =
      WINDOW_SHELL | BOND_ADDR_W'(hv_bond_pkg::SHELL_LANE0_EARLY);
  localparam int unsigned SHELL_COUNTERS = 4;

  // Shell interrupt sources of a lane's framing flags, and the flags' bits
  localparam int unsigned LANE_EARLY = 1;
  localparam int unsigned LANE_MISSING = 2;
  localparam int unsigned SHELL_IRQ_SOURCES = hv_bond_pkg::SHELL_IRQ_SOURCES;

  // Skew and output slack that the shell absorbs
  localparam int unsigned DESKEW_SLACK = hv_bond_pkg::DESKEW_SLACK;
  localparam int unsigned ENC_OUT_SLACK = hv_bond_pkg::ENC_OUT_SLACK;
  localparam int unsigned SHELL_LLR_LATENCY = hv_bond_pkg::SHELL_LLR_LATENCY;

  // Pairs whose framing flags each lane's status merge holds
  localparam int unsigned FLAG_FIFO_DEPTH = hv_bond_pkg::FLAG_FIFO_DEPTH;

  // Shell model: framing of a lane job's packet and the merged status of a pair
  import "DPI-C" function int tb_bond_lane_finish(
    input  int id,
    output int flags
  );
  import "DPI-C" function void tb_bond_pair_user(
    input int lane0_id,
    input int lane1_id,
    output bit [BOND_DEC_USER_W-1:0] user
  );
  import "DPI-C" function int tb_bond_pair_latency();
endpackage
