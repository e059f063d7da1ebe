rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_event_if.sv
rtl/hv_ecc_if.sv
rtl/hv_commit.sv
rtl/hv_profile_store.sv
rtl/hv_ecc_regs.sv
rtl/hv_regs.sv
dv/regs/tb_regs.sv
