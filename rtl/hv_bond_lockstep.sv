// Lockstep check of the bonded block. The control outputs of the two instances are compared in
// every cycle, group by group. The first cycle with a difference sets the sticky fault and captures
// the groups that differed, and only reset clears them.
module hv_bond_lockstep
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lane_control_t [LANES-1:0] control,

    hv_bond_event_if.lockstep events
);

  logic [LOCKSTEP_GROUPS-1:0] differ;
  logic fault_set;
  logic fault_q;
  logic [LOCKSTEP_GROUPS-1:0] groups_q;

  // Groups of SHELL_FAULT
  always_comb begin
    differ = '0;
    differ[GROUP_DEC_DESC] = control[0].dec_desc_tready != control[1].dec_desc_tready;
    differ[GROUP_LLR] = control[0].llr_tready != control[1].llr_tready;
    differ[GROUP_DEC_OUT] = {control[0].dec_out_tvalid, control[0].dec_out_tlast} !=
        {control[1].dec_out_tvalid, control[1].dec_out_tlast};
    differ[GROUP_SOFT_OUT] = {control[0].soft_out_tvalid, control[0].soft_out_tlast} !=
        {control[1].soft_out_tvalid, control[1].soft_out_tlast};
    differ[GROUP_ENC_DESC] = control[0].enc_desc_tready != control[1].enc_desc_tready;
    differ[GROUP_ENC_IN] = control[0].enc_in_tready != control[1].enc_in_tready;
    differ[GROUP_ENC_OUT] = {control[0].enc_out_tvalid, control[0].enc_out_tlast} !=
        {control[1].enc_out_tvalid, control[1].enc_out_tlast};
    differ[GROUP_APB] = control[0].pready != control[1].pready;
  end

  // fault_set is high in the cycle of the difference itself, so that the fault, the captured
  // groups and the interrupt source all appear in the next cycle.
  assign fault_set = rst_n && !fault_q && differ != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q  <= 1'b0;
      groups_q <= '0;
    end else if (fault_set) begin
      fault_q  <= 1'b1;
      groups_q <= differ;
    end
  end

  assign events.fault = fault_q;
  assign events.fault_set = fault_set;
  assign events.fault_groups = groups_q;

endmodule
