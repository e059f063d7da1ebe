`verilator_config

// Every stage is built once and instantiated 24 times
hier_block -module "hv_stage"

// The wrappers that Verilator writes for the stage blocks are not design source
coverage_off -file "*/Vhv_stage*/*"
