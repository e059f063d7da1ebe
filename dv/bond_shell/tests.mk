# Unit test of the bonded block's APB bridge, shell registers and lockstep check with stand-ins for
# the two instances, in Verilator and in the simulator, with and without the statistics option, and
# a lint and design-rule run of the three units alone

TESTS += bond_shell

BOND_SHELL_DIR := $(BUILD)/bond_shell
BOND_SHELL_SOURCES := -f dv/bond_shell/tb_bond_shell.f
BOND_SHELL_WAIVERS := dv/bond_shell/tb_bond_shell.vlt
BOND_SHELL_SEEDS := 1 2
bond_shell.stats.params :=
bond_shell.no_stats.params := -GSTATS_EN=0

.PHONY: test-bond_shell
$(foreach option,stats no_stats, \
  $(eval $(call verilator_model,$(BOND_SHELL_DIR)/$(option),tb_bond_shell, \
    $(bond_shell.$(option).params) $(BOND_SHELL_WAIVERS) $(BOND_SHELL_SOURCES))) \
  $(foreach seed,$(BOND_SHELL_SEEDS), \
    $(eval $(call verilator_test,bond_shell,$(subst _,-,$(option))-verilator-$(seed), \
      $(BOND_SHELL_DIR)/$(option),tb_bond_shell,$(seed),))))
$(eval $(call test_run,bond_shell,sim-1,,$(call sim_run,$(BOND_SHELL_SOURCES),tb_bond_shell,1)))
$(eval $(call test_run,bond_shell,no-stats-sim-2,,$(call sim_run,-GSTATS_EN=0 $(BOND_SHELL_SOURCES),tb_bond_shell,2)))

# Lint, format and design rules of the shell units on their own, through a wrapper with flat ports
BOND_SHELL_FORMAT := rtl/hv_bond_apb.sv rtl/hv_bond_regs.sv rtl/hv_bond_lockstep.sv \
  rtl/hv_apb_completer.sv rtl/hv_irq_unit.sv \
  rtl/check/hv_bond_apb_checker.sv rtl/check/hv_bond_regs_checker.sv \
  rtl/check/hv_bond_lockstep_checker.sv rtl/check/hv_bond_shell_binds.sv \
  $(sort $(wildcard dv/bond_shell/*.sv))
BOND_SHELL_CHECKERS := rtl/check/hv_bond_apb_checker.sv rtl/check/hv_bond_regs_checker.sv \
  rtl/check/hv_bond_lockstep_checker.sv rtl/check/hv_bond_shell_binds.sv

.PHONY: lint-bond_shell elab-bond_shell
lint: lint-bond_shell
elab: elab-bond_shell
lint-bond_shell:
	$(VERIBLE_FORMAT) --verify --inplace $(BOND_SHELL_FORMAT)
	for stats in 1 0; do \
	  $(VERILATOR) --lint-only -Wall --quiet -GSTATS_EN=$$stats --top-module bond_shell_lint_top \
	    $(LINT_WAIVERS) dv/bond_shell/bond_shell_lint.vlt -f dv/bond_shell/bond_shell_lint.f \
	    $(BOND_SHELL_CHECKERS); \
	  $(SLANG) $(SLANG_FLAGS) -G STATS_EN=$$stats --top bond_shell_lint_top \
	    -f dv/bond_shell/bond_shell_lint.f $(BOND_SHELL_CHECKERS); \
	done

elab-bond_shell:
	$(call elab_check,bond_shell_lint_top,dv/bond_shell/bond_shell_lint.f,,,$(BOND_SHELL_DIR)/elab)
	$(call elab_check,bond_shell_lint_top,dv/bond_shell/bond_shell_lint.f,STATS_EN=0,,$(BOND_SHELL_DIR)/elab-no-stats)
