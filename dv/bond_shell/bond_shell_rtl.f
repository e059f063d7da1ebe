rtl/hv_pkg.sv
rtl/hv_bond_pkg.sv
rtl/hv_apb_if.sv
rtl/hv_reg_access_if.sv
rtl/hv_irq_if.sv
rtl/hv_bond_event_if.sv
rtl/hv_bond_apb.sv
rtl/hv_apb_completer.sv
rtl/hv_irq_unit.sv
rtl/hv_bond_regs.sv
rtl/hv_bond_lockstep.sv
