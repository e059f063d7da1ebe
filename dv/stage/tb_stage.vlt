`verilator_config

// Every stage is built once and instantiated thirteen times
hier_block -module "hv_stage"
