-f dv/bond_shell/bond_shell_rtl.f
rtl/check/hv_bond_apb_checker.sv
rtl/check/hv_bond_regs_checker.sv
rtl/check/hv_bond_lockstep_checker.sv
rtl/check/hv_bond_shell_binds.sv
dv/bond_shell/tb_bond_shell_pkg.sv
dv/bond_shell/tb_apb_completer.sv
dv/bond_shell/tb_bond_shell.sv
