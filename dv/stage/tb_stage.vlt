`verilator_config

// The stage is built once with ECC, instantiated thirteen times, and once without
hier_block -module "hv_stage"

// The wrappers that Verilator writes for the stage blocks are not design source
coverage_off -file "*/Vhv_stage*/*"

// The tasks that build the schedule, and the final checks, stay out of line, because inlined they
// made the initial block one function of 120,000 lines of C++. They read and write the testbench's
// own variables, which Verilator cannot schedule across such a call, so it warns. That is safe
// here, because they run before reset is released or after the last check, and no logic is
// sensitive to those variables.
lint_off -rule IMPURE -file "*dv/stage/tb_stage.sv"
