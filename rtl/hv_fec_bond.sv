// Helvellyn-FEC bonded block: two hv_fec_top instances in lockstep for an 80 Gb/s-class link
module hv_fec_bond
  import hv_pkg::*;
  import hv_bond_pkg::*;
#(
    parameter bit ENCODER_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit SHORTENING_EN = 1'b1,
    parameter bit SOFT_EN = 1'b1,
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB4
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

    output logic irq,

    // Decoder descriptors, one per pair
    input  logic              dec_desc_tvalid,
    output logic              dec_desc_tready,
    input  logic [DESC_W-1:0] dec_desc_tdata,

    // LLR slots of lane 0
    input  logic                  llr0_tvalid,
    output logic                  llr0_tready,
    input  logic [LLR_SLOT_W-1:0] llr0_tdata,
    input  logic                  llr0_tlast,

    // LLR slots of lane 1
    input  logic                  llr1_tvalid,
    output logic                  llr1_tready,
    input  logic [LLR_SLOT_W-1:0] llr1_tdata,
    input  logic                  llr1_tlast,

    // Decoded information, lane 0 in the low half
    output logic                       dec_out_tvalid,
    input  logic                       dec_out_tready,
    output logic [    BOND_BEAT_W-1:0] dec_out_tdata,
    output logic                       dec_out_tlast,
    output logic [BOND_DEC_USER_W-1:0] dec_out_tuser,

    // Soft values, lane 0 in the low half
    output logic                        soft_out_tvalid,
    input  logic                        soft_out_tready,
    output logic [BOND_SOFT_BEAT_W-1:0] soft_out_tdata,
    output logic                        soft_out_tlast,

    // Encoder descriptors, one per pair
    input  logic              enc_desc_tvalid,
    output logic              enc_desc_tready,
    input  logic [DESC_W-1:0] enc_desc_tdata,

    // Information to encode, lane 0 in the low half
    input  logic                   enc_in_tvalid,
    output logic                   enc_in_tready,
    input  logic [BOND_BEAT_W-1:0] enc_in_tdata,
    input  logic                   enc_in_tlast,

    // Coded slots of lane 0
    output logic                    enc_out0_tvalid,
    input  logic                    enc_out0_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out0_tdata,
    output logic                    enc_out0_tlast,
    output logic [  ENC_USER_W-1:0] enc_out0_tuser,

    // Coded slots of lane 1
    output logic                    enc_out1_tvalid,
    input  logic                    enc_out1_tready,
    output logic [SLOT_SYMBOLS-1:0] enc_out1_tdata,
    output logic                    enc_out1_tlast,
    output logic [  ENC_USER_W-1:0] enc_out1_tuser
);

  // Instances u_lane0 and u_lane1 of hv_fec_top, and the shell around them

endmodule
