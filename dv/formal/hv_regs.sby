[tasks]
regs_bank_lock

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hv_regs_formal hv_pkg.sv hv_stage_pkg.sv hv_table_if.sv hv_bank_if.sv hv_event_if.sv hv_ecc_if.sv hv_apb_if.sv hv_reg_access_if.sv hv_irq_if.sv hv_ram_1r1w_free.sv hv_apb_completer.sv hv_irq_unit.sv hv_commit.sv hv_profile_store.sv hv_ecc_regs.sv hv_regs.sv hv_regs_formal.sv
prep -top hv_regs_formal
memory_map

[files]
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
dv/formal/hv_ram_1r1w_free.sv
dv/formal/hv_regs_formal.sv
