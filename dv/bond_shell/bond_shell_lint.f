-f dv/bond_shell/bond_shell_rtl.f
dv/bond_shell/bond_shell_lint_top.sv
