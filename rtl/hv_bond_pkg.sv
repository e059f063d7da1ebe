// Shared definitions of the bonded block
package hv_bond_pkg;
  import hv_pkg::*;

  localparam int unsigned LANES = 2;

  // APB windows, selected by paddr[13:12]
  localparam int unsigned BOND_ADDR_W = APB_ADDR_W + 2;

  typedef enum logic [1:0] {
    WINDOW_BROADCAST = 2'd0,
    WINDOW_LANE0     = 2'd1,
    WINDOW_LANE1     = 2'd2,
    WINDOW_SHELL     = 2'd3
  } window_e;

  // Instance registers that the bridge decodes
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_INJECT = 12'h06C;
  localparam int unsigned CTRL_CLEAR_COUNTERS_BIT = 1;

  // Shell registers, offsets in the shell window
  localparam logic [APB_ADDR_W-1:0] SHELL_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] SHELL_FAULT = 12'h004;
  localparam logic [APB_ADDR_W-1:0] SHELL_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] SHELL_IRQ_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] SHELL_LANE0_EARLY = 12'h010;
  localparam logic [APB_ADDR_W-1:0] SHELL_LANE0_MISSING = 12'h014;
  localparam logic [APB_ADDR_W-1:0] SHELL_LANE1_EARLY = 12'h018;
  localparam logic [APB_ADDR_W-1:0] SHELL_LANE1_MISSING = 12'h01C;

  // SHELL_STATUS fields
  localparam int unsigned STATUS_LOCKSTEP_FAULT = 0;
  localparam int unsigned STATUS_LANE0_IRQ = 1;
  localparam int unsigned STATUS_LANE1_IRQ = 2;

  // Shell interrupt sources, bits of SHELL_IRQ_STATUS and SHELL_IRQ_ENABLE
  localparam int unsigned IRQ_LOCKSTEP = 0;
  localparam int unsigned IRQ_LANE0_EARLY = 1;
  localparam int unsigned IRQ_LANE0_MISSING = 2;
  localparam int unsigned IRQ_LANE1_EARLY = 3;
  localparam int unsigned IRQ_LANE1_MISSING = 4;
  localparam int unsigned SHELL_IRQ_SOURCES = 5;
  localparam logic [SHELL_IRQ_SOURCES-1:0] SHELL_IRQ_ENABLE_RESET = '1;

  // Control outputs of one instance that the lockstep check compares, one group per bit of
  // SHELL_FAULT
  localparam int unsigned GROUP_DEC_DESC = 0;
  localparam int unsigned GROUP_LLR = 1;
  localparam int unsigned GROUP_DEC_OUT = 2;
  localparam int unsigned GROUP_SOFT_OUT = 3;
  localparam int unsigned GROUP_ENC_DESC = 4;
  localparam int unsigned GROUP_ENC_IN = 5;
  localparam int unsigned GROUP_ENC_OUT = 6;
  localparam int unsigned GROUP_APB = 7;
  localparam int unsigned LOCKSTEP_GROUPS = 8;

  typedef struct packed {
    logic pready;
    logic enc_out_tlast;
    logic enc_out_tvalid;
    logic enc_in_tready;
    logic enc_desc_tready;
    logic soft_out_tlast;
    logic soft_out_tvalid;
    logic dec_out_tlast;
    logic dec_out_tvalid;
    logic llr_tready;
    logic dec_desc_tready;
  } lane_control_t;

  // Framing errors of one lane's half of a pair
  typedef struct packed {
    logic missing;
    logic early;
  } lane_flags_t;

  // Buffers. A lane absorbs SLACK slots of stall or skew; the two extra entries hold the slot in
  // flight and cover the registered room.
  localparam int unsigned DESKEW_SLACK = 64;
  localparam int unsigned DESKEW_DEPTH = DESKEW_SLACK + 2;
  localparam int unsigned ENC_OUT_SLACK = 64;
  localparam int unsigned ENC_OUT_DEPTH = ENC_OUT_SLACK + 2;
  localparam int unsigned LENGTH_FIFO_DEPTH = 16;
  localparam int unsigned FLAG_FIFO_DEPTH = 64;

  // Cycles from a slot accepted on an empty lane to the same slot offered to the instances
  localparam int unsigned SHELL_LLR_LATENCY = 2;

  localparam int unsigned BOND_BEAT_W = LANES * BEAT_W;
  localparam int unsigned BOND_SOFT_BEAT_W = LANES * SOFT_BEAT_W;
  localparam int unsigned BOND_DEC_USER_W = LANES * DEC_USER_W;

  // Status bits of a lane's frame status that the shell reads or writes
  localparam int unsigned STATUS_DESC_INVALID_BIT = 17;
  localparam int unsigned STATUS_TLAST_EARLY_BIT = 18;
  localparam int unsigned STATUS_TLAST_MISSING_BIT = 19;
endpackage
