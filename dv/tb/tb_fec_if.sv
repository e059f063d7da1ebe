// Ports of hv_fec_top as the testbench drives and samples them
interface tb_fec_if
  import hv_pkg::*;
(
    input logic clk
);
  logic rst_n;

  // APB4
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Decoder
  logic dec_desc_tvalid;
  logic dec_desc_tready;
  logic [DESC_W-1:0] dec_desc_tdata;
  logic llr_tvalid;
  logic llr_tready;
  logic [LLR_SLOT_W-1:0] llr_tdata;
  logic llr_tlast;
  logic dec_out_tvalid;
  logic dec_out_tready;
  logic [BEAT_W-1:0] dec_out_tdata;
  logic dec_out_tlast;
  logic [DEC_USER_W-1:0] dec_out_tuser;
  logic soft_out_tvalid;
  logic soft_out_tready;
  logic [SOFT_BEAT_W-1:0] soft_out_tdata;
  logic soft_out_tlast;

  // Encoder
  logic enc_desc_tvalid;
  logic enc_desc_tready;
  logic [DESC_W-1:0] enc_desc_tdata;
  logic enc_in_tvalid;
  logic enc_in_tready;
  logic [BEAT_W-1:0] enc_in_tdata;
  logic enc_in_tlast;
  logic enc_out_tvalid;
  logic enc_out_tready;
  logic [SLOT_SYMBOLS-1:0] enc_out_tdata;
  logic enc_out_tlast;
  logic [ENC_USER_W-1:0] enc_out_tuser;

  // Decoder advance, observed inside the top
  logic advance;

  // Rising edges so far, and cycles with advance low before the current edge. Both change after
  // the edge, so every process that wakes on the edge reads the same values.
  longint unsigned cycle = 0;
  longint unsigned advance_low = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (advance !== 1'b1) advance_low <= advance_low + 1;
  end
endinterface
