`verilator_config

// The stage is built once with ECC, instantiated thirteen times, and once without
hier_block -module "hv_stage"

// The wrappers that Verilator writes for the stage blocks are not design source
coverage_off -file "*/Vhv_stage*/*"
