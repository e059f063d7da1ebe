`verilator_config

// Every stage is built once and instantiated thirteen times
hier_block -module "hv_stage"

// The wrapper that Verilator writes for the stage block is not design source
coverage_off -file "*/Vhv_stage/*"
