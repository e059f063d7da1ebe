// Ports of hv_fec_bond at their full width, and signals observed or forced inside its instances
interface tb_bond_if
  import hv_pkg::*;
  import hv_bond_pkg::LANES;
  import hv_bond_pkg::BOND_BEAT_W;
  import hv_bond_pkg::BOND_SOFT_BEAT_W;
  import hv_bond_pkg::BOND_DEC_USER_W;
  import hv_bond_pkg::FLAG_FIFO_DEPTH;
(
    input logic clk
);
  // Window of an APB transfer, paddr[13:12]
  logic [1:0] window;

  // Outputs of the pair streams
  logic dec_out_tvalid;
  logic [BOND_BEAT_W-1:0] dec_out_tdata;
  logic dec_out_tlast;
  logic [BOND_DEC_USER_W-1:0] dec_out_tuser;
  logic soft_out_tvalid;
  logic [BOND_SOFT_BEAT_W-1:0] soft_out_tdata;
  logic soft_out_tlast;
  logic enc_in_tready;

  // Inside the instances: LLR handshake, interrupt and decoder advance of each lane
  logic [LANES-1:0] lane_llr_tvalid;
  logic [LANES-1:0] lane_llr_tready;
  logic [LANES-1:0] lane_llr_tlast;
  logic [LANES-1:0] lane_irq;
  logic [LANES-1:0] lane_advance;

  // Inside the status merge: pairs whose error frame left before the lane pushed their flags
  logic [LANES-1:0][$clog2(FLAG_FIFO_DEPTH+1)-1:0] owed_pairs;

  // Inside the status merge: pairs whose flags wait in each lane's flag FIFO
  logic [LANES-1:0][$clog2(FLAG_FIFO_DEPTH+1)-1:0] flag_pairs;

  // Forces on lane 1's inputs, which break lockstep: held low while set
  logic force_lane1_dec_out_tready;
  logic force_lane1_llr_tvalid;
  logic force_lane1_psel;

  // Held low while set too, on the pready that lane 1's instance drives into the shell
  logic force_lane1_pready;

  // Rising edges so far, and the slot pairs that u_lane0 took since the last clear, with the
  // edges of the first and the last
  longint unsigned cycle = 0;
  longint unsigned pair_slots = 0;
  longint unsigned pair_first = 0;
  longint unsigned pair_last = 0;
  bit clear_pair_slots;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (clear_pair_slots) begin
      pair_slots <= 0;
    end else if (lane_llr_tvalid[0] === 1'b1 && lane_llr_tready[0] === 1'b1) begin
      if (pair_slots == 0) pair_first <= cycle;
      pair_slots <= pair_slots + 1;
      pair_last  <= cycle;
    end
  end
endinterface
