// Assertions on the lockstep check: first difference, sticky fault and captured groups
module hv_bond_lockstep_checker
  import hv_bond_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lane_control_t [LANES-1:0] control,

    input logic                       fault,
    input logic                       fault_set,
    input logic [LOCKSTEP_GROUPS-1:0] fault_groups
);

  logic [LOCKSTEP_GROUPS-1:0] differ;
  logic [LOCKSTEP_GROUPS-1:0] differ_q;

  default clocking @(posedge clk);
  endclocking

  // Reset is sampled like every other input, as in the primitive checkers.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // Groups that differ, from the table of compared signals
  always_comb begin
    differ = '0;
    differ[GROUP_DEC_DESC] = control[0].dec_desc_tready ^ control[1].dec_desc_tready;
    differ[GROUP_LLR] = control[0].llr_tready ^ control[1].llr_tready;
    differ[GROUP_DEC_OUT] = (control[0].dec_out_tvalid ^ control[1].dec_out_tvalid) ||
        (control[0].dec_out_tlast ^ control[1].dec_out_tlast);
    differ[GROUP_SOFT_OUT] = (control[0].soft_out_tvalid ^ control[1].soft_out_tvalid) ||
        (control[0].soft_out_tlast ^ control[1].soft_out_tlast);
    differ[GROUP_ENC_DESC] = control[0].enc_desc_tready ^ control[1].enc_desc_tready;
    differ[GROUP_ENC_IN] = control[0].enc_in_tready ^ control[1].enc_in_tready;
    differ[GROUP_ENC_OUT] = (control[0].enc_out_tvalid ^ control[1].enc_out_tvalid) ||
        (control[0].enc_out_tlast ^ control[1].enc_out_tlast);
    differ[GROUP_APB] = control[0].pready ^ control[1].pready;
  end

  always_ff @(posedge clk) differ_q <= differ;

  // Reset
  reset_clears :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !fault_set)
  else $error("fault_set in reset");

  reset_leaves_no_fault :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !fault && fault_groups == '0)
  else $error("fault or groups left by reset");

  // First difference
  first_difference_sets :
  assert property (!fault && differ != '0 |-> fault_set)
  else $error("difference in groups %b without fault_set", differ);

  set_only_on_difference :
  assert property (fault_set |-> !fault && differ != '0)
  else $error("fault_set without a first difference");

  set_raises_fault :
  assert property (fault_set |=> fault && fault_groups == differ_q)
  else $error("fault or groups not captured after fault_set");

  // Sticky until reset
  fault_sticky :
  assert property (fault |=> fault && $stable(fault_groups))
  else $error("fault or captured groups changed before reset");

  fault_rises_by_set :
  assert property (!fault && !fault_set |=> !fault)
  else $error("fault rose without fault_set");

  groups_with_fault :
  assert property (fault == (fault_groups != '0))
  else $error("captured groups %b disagree with the fault", fault_groups);

endmodule
