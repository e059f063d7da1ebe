rtl/hv_pkg.sv
rtl/hv_stage_pkg.sv
rtl/hv_table_if.sv
rtl/hv_bank_if.sv
rtl/hv_event_if.sv
rtl/hv_ecc_if.sv
rtl/hv_apb_if.sv
rtl/hv_reg_access_if.sv
rtl/hv_irq_if.sv
rtl/hv_apb_completer.sv
rtl/hv_irq_unit.sv
rtl/hv_commit.sv
rtl/hv_profile_store.sv
rtl/hv_ecc_regs.sv
rtl/hv_regs.sv
dv/regs/tb_regs.sv
