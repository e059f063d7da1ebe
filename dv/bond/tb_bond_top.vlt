`verilator_config

// Each instance is built once and used for both lanes, and its twelve stages once inside it
hier_block -module "hv_fec_top"
hier_block -module "hv_stage"

// The wrappers that Verilator writes for the blocks are not design source
coverage_off -file "*/Vhv_fec_top*/*"
coverage_off -file "*/Vhv_stage*/*"

// The lockstep tests force some of lane 1's outputs, which the block's wrapper also drives
lint_off -rule MULTIDRIVEN -file "*/Vhv_fec_top_*"

// Every output of a block is taken to depend on every input, so the forks, which pass each lane's
// tready to the other lane's tvalid, appear to loop through the instances
lint_off -rule UNOPTFLAT -file "*/Vhv_fec_top_*"
lint_off -rule UNOPTFLAT -file "*/hv_fec_bond.sv" -match "*join_llr_tvalid*"
