# Synthesis, layout and equivalence targets (see syn/README.rst)

SYN_BUILD := $(BUILD)/syn
SYN_SDC := syn/hv_fec.sdc
SYN_CONFIG := syn/config.mk

# Units that synthesize alone; make pnr lays out those that the top instantiates
SYN_UNITS := hv_stage hv_cn_array hv_shift_net hv_regs hv_frame_sched hv_llr_ingress hv_syndrome \
  hv_egress hv_encoder
PNR_UNITS := hv_stage hv_regs hv_frame_sched hv_llr_ingress hv_syndrome hv_egress hv_encoder
SYN_TOP := hv_fec_top

# Sizes and their file lists
full.list := rtl/hv_fec.f
layout.list := rtl/hv_fec_layout.f

# ASAP7 at the slow corner, register files last
ASAP7 := $(FLOW_HOME)/platforms/asap7
SYN_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_LIBS := $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib) $(SYN_MACROS:%=$(ASAP7)/lib/NLDM/%.lib)
SYN_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYN_MACROS:%=$(ASAP7)/lef/%.lef)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_DEPENDS := $(SYN_SDC) tools/synth.tcl $(wildcard rtl/*.sv rtl/*.f rtl/prim/*.sv rtl/prim/*.f rtl/bch/*.sv)

.PHONY: synth pnr check-flow-home
check-flow-home:
	@test -d "$(ASAP7)" || { echo "FLOW_HOME does not hold the asap7 platform"; exit 1; }

# $(call syn_build,SIZE,TOP,KEPT,TARGET,BOXES[,LIST]); LIST replaces the size's file list
define syn_build
$(SYN_BUILD)/$(1)/$(2)/$(2).v: $(SYN_DEPENDS) | check-flow-home
	$$(call synth_run,$(2),$(or $(6),$($(1).list)),$$(@D),$(3),$(5))

ifneq ($(4),)
.PHONY: $(4)
$(4): $(SYN_BUILD)/$(1)/$(2)/$(2).v
	@echo "$(2) at the $(1) size:"
	@$$(call synth_summary,$(SYN_BUILD)/$(1)/$(2))
endif
endef

$(foreach unit,$(SYN_UNITS),$(eval $(call syn_build,full,$(unit),,synth-$(unit))))
$(foreach unit,$(SYN_UNITS),$(eval $(call syn_build,layout,$(unit),,synth-layout-$(unit))))

# The bonded block's shell units alone at full size. Their list holds the package of the single
# instance, the bonded block's package, interfaces and units, and the APB completer and interrupt
# unit that the shell registers share with the register file.
BOND_SYN_UNITS := hv_bond_apb hv_bond_regs
BOND_SYN_FILES := rtl/hv_pkg.sv rtl/hv_bond_pkg.sv rtl/hv_apb_if.sv rtl/hv_reg_access_if.sv \
  rtl/hv_irq_if.sv rtl/hv_bond_event_if.sv rtl/hv_apb_completer.sv rtl/hv_irq_unit.sv \
  $(BOND_SYN_UNITS:%=rtl/%.sv)
bond.list := $(SYN_BUILD)/bond/sources.f

$(bond.list): $(BOND_SYN_FILES)
	@mkdir -p $(@D)
	@printf '%s\n' $^ > $@

$(foreach unit,$(BOND_SYN_UNITS),$(eval $(call syn_build,bond,$(unit),,synth-$(unit))))
$(foreach unit,$(BOND_SYN_UNITS),$(eval $(SYN_BUILD)/bond/$(unit)/$(unit).v: $(bond.list)))

# The bonded block's two LLR lanes, join and status merge at full size, each kept whole, through the
# flat-port wrapper of their unit test. A unit alone would take its stream interfaces at their
# default width of 8 bits.
BOND_LANE_SYN_TOP := bond_lane_top
BOND_LANE_SYN_LIST := dv/bond_lane/bond_lane.f
BOND_LANE_SYN_KEPT := hv_bond_llr_lane hv_bond_join hv_bond_status
BOND_LANE_SYN_DIR := $(SYN_BUILD)/full/$(BOND_LANE_SYN_TOP)
$(eval $(call syn_build,full,$(BOND_LANE_SYN_TOP),$(BOND_LANE_SYN_KEPT),,,$(BOND_LANE_SYN_LIST)))
$(BOND_LANE_SYN_DIR)/$(BOND_LANE_SYN_TOP).v: $(BOND_LANE_SYN_LIST) dv/bond_lane/bond_lane_rtl.f \
  dv/bond_lane/bond_lane_top.sv

.PHONY: synth-bond_lane
synth-bond_lane: $(BOND_LANE_SYN_DIR)/$(BOND_LANE_SYN_TOP).v
	@echo "two LLR lanes, join and status merge at the full size:"
	@$(call synth_summary,$(BOND_LANE_SYN_DIR))
	$(call synth_units,$(BOND_LANE_SYN_DIR))

# One window bank through the RAM wrapper at each part width, once as flops and once as the
# register-file macros that the wrapper tiles past its flop limit. The macro builds read a copy of
# the primitives' package whose flop limit is zero. The depth is WINDOW_WORDS at full size.
WINDOW_BANK_DEPTH := 19
WINDOW_BANK_WIDTHS := 16 32 48
WINDOW_BANK_DIR := $(SYN_BUILD)/window_bank
WINDOW_BANK_FORMS := flops macros
window_bank_flops.list := $(PRIM_LIST)
window_bank_macros.list := $(WINDOW_BANK_DIR)/macros.f

$(WINDOW_BANK_DIR)/macros.f: rtl/prim/hv_prim_pkg.sv rtl/prim/hv_ram_1r1w.sv
	@mkdir -p $(@D)
	sed 's/FLOP_ARRAY_MAX_BITS = [0-9]*;/FLOP_ARRAY_MAX_BITS = 0;/' rtl/prim/hv_prim_pkg.sv \
	  > $(@D)/hv_prim_pkg.sv
	grep -q 'FLOP_ARRAY_MAX_BITS = 0;' $(@D)/hv_prim_pkg.sv
	printf '%s\n' $(@D)/hv_prim_pkg.sv rtl/prim/hv_ram_1r1w.sv > $@

# $(call window_bank_build,FORM,WIDTH)
define window_bank_build
$(WINDOW_BANK_DIR)/$(1)_$(2)/hv_ram_1r1w.v: $(window_bank_$(1).list) $(SYN_DEPENDS) | check-flow-home
	$$(call synth_run,hv_ram_1r1w,$(window_bank_$(1).list),$$(@D),,,DEPTH=$(WINDOW_BANK_DEPTH) WIDTH=$(2))
endef
$(foreach form,$(WINDOW_BANK_FORMS),$(foreach width,$(WINDOW_BANK_WIDTHS),\
  $(eval $(call window_bank_build,$(form),$(width)))))

.PHONY: synth-window_bank
synth-window_bank: $(foreach form,$(WINDOW_BANK_FORMS),$(foreach width,$(WINDOW_BANK_WIDTHS),\
  $(WINDOW_BANK_DIR)/$(form)_$(width)/hv_ram_1r1w.v))
	@for width in $(WINDOW_BANK_WIDTHS); do for form in $(WINDOW_BANK_FORMS); do \
	  echo "window bank of $(WINDOW_BANK_DEPTH) x $$width bits as $$form:"; \
	  $(call synth_summary,$(WINDOW_BANK_DIR)/$${form}_$${width}); \
	done; done

# The egress's soft FIFO (16 beats of 513 bits) in both forms: as one hv_fifo that the RAM wrapper
# maps to register-file macros, and as one of the three flop slices that the egress builds.
SOFT_FIFO_DEPTH := 16
SOFT_FIFO_DIR := $(SYN_BUILD)/soft_fifo
soft_fifo_macros.width := 513
soft_fifo_flops.width := 171

# $(call soft_fifo_build,FORM)
define soft_fifo_build
$(SOFT_FIFO_DIR)/$(1)/hv_fifo.v: $(SYN_DEPENDS) | check-flow-home
	$$(call synth_run,hv_fifo,$(PRIM_LIST),$$(@D),,,DEPTH=$(SOFT_FIFO_DEPTH) WIDTH=$(soft_fifo_$(1).width))
endef
$(foreach form,macros flops,$(eval $(call soft_fifo_build,$(form))))

.PHONY: synth-soft_fifo
synth-soft_fifo: $(SOFT_FIFO_DIR)/macros/hv_fifo.v $(SOFT_FIFO_DIR)/flops/hv_fifo.v
	@echo "soft FIFO of $(SOFT_FIFO_DEPTH) x $(soft_fifo_macros.width) bits as macros:"
	@$(call synth_summary,$(SOFT_FIFO_DIR)/macros)
	@echo "one of three flop slices of $(SOFT_FIFO_DEPTH) x $(soft_fifo_flops.width) bits:"
	@$(call synth_summary,$(SOFT_FIFO_DIR)/flops)

# The whole design. Twelve flat stages are past the memory of our machines, so the stage is a black
# box here, synthesized once by synth-hv_stage, and counts twelve times.
SYN_KEPT := hv_regs hv_frame_sched hv_llr_ingress hv_syndrome hv_egress hv_encoder
$(eval $(call syn_build,full,$(SYN_TOP),$(SYN_KEPT),,hv_stage))
$(eval $(call syn_build,layout,$(SYN_TOP),$(SYN_KEPT),synth-layout-$(SYN_TOP),hv_stage))

synth: $(SYN_BUILD)/full/$(SYN_TOP)/$(SYN_TOP).v synth-hv_stage
	@echo "$(SYN_TOP) at the full size, stages apart:"
	@$(call synth_summary,$(SYN_BUILD)/full/$(SYN_TOP))
	$(call synth_units,$(SYN_BUILD)/full/$(SYN_TOP))
	@echo "hv_stage, each of 12:"
	@$(call synth_summary,$(SYN_BUILD)/full/hv_stage)

# The BCH outer codec at full size, each unit kept whole
bch.list := rtl/hv_bch.f
BCH_SYN_TOP := hv_bch_top
BCH_SYN_KEPT := hv_bch_enc hv_bch_syndrome hv_bch_keq hv_bch_buffer hv_bch_chien hv_bch_chien_lane \
  hv_bch_dec_out hv_bch_regs
$(eval $(call syn_build,bch,$(BCH_SYN_TOP),$(BCH_SYN_KEPT),,))

.PHONY: synth-bch
synth-bch: $(SYN_BUILD)/bch/$(BCH_SYN_TOP)/$(BCH_SYN_TOP).v
	@echo "$(BCH_SYN_TOP) at the full size:"
	@$(call synth_summary,$(SYN_BUILD)/bch/$(BCH_SYN_TOP))
	$(call synth_units,$(SYN_BUILD)/bch/$(BCH_SYN_TOP))

# The bonded block at full size: the fork and the coded-output FIFO alone, and the shell around two
# instances that are black boxes here. The instances' own figures are those of make synth. A top's
# interface ports would take the interface's default widths, so the FIFO is synthesized inside a
# wrapper with flat ports.
bond.list := rtl/hv_fec_bond.f
bond_alone.list := syn/hv_bond_alone.f
BOND_SYN_TOP := hv_fec_bond
BOND_SYN_KEPT := hv_bond_apb hv_bond_regs hv_bond_lockstep hv_bond_llr_lane hv_bond_join \
  hv_bond_status hv_bond_fork hv_bond_enc_out
hv_bond_fork.alone := hv_bond_fork
hv_bond_enc_out.alone := hv_bond_enc_out_alone
BOND_SYN_UNITS := hv_bond_fork hv_bond_enc_out

$(eval $(call syn_build,bond,$(BOND_SYN_TOP),$(BOND_SYN_KEPT),,$(SYN_TOP)))

# $(call bond_unit_build,UNIT)
define bond_unit_build
$(call syn_build,bond_alone,$($(1).alone),,,)
$(SYN_BUILD)/bond_alone/$($(1).alone)/$($(1).alone).v: $(bond_alone.list) syn/hv_bond_enc_out_alone.sv

.PHONY: synth-$(1)
synth-$(1): $(SYN_BUILD)/bond_alone/$($(1).alone)/$($(1).alone).v
	@echo "$(1) at the full size:"
	@$$(call synth_summary,$(SYN_BUILD)/bond_alone/$($(1).alone))
endef
$(foreach unit,$(BOND_SYN_UNITS),$(eval $(call bond_unit_build,$(unit))))

.PHONY: synth-bond
synth-bond: $(SYN_BUILD)/bond/$(BOND_SYN_TOP)/$(BOND_SYN_TOP).v
	@echo "$(BOND_SYN_TOP) at the full size, instances apart:"
	@$(call synth_summary,$(SYN_BUILD)/bond/$(BOND_SYN_TOP))
	$(call synth_units,$(SYN_BUILD)/bond/$(BOND_SYN_TOP))

# The same shell at the layout size, which the bonded gate-level runs simulate
bond_layout.list := rtl/hv_fec_bond_layout.f
$(eval $(call syn_build,bond_layout,$(BOND_SYN_TOP),$(BOND_SYN_KEPT),,$(SYN_TOP)))

.PHONY: synth-layout-bond
synth-layout-bond: $(SYN_BUILD)/bond_layout/$(BOND_SYN_TOP)/$(BOND_SYN_TOP).v
	@echo "$(BOND_SYN_TOP) at the layout size, instances apart:"
	@$(call synth_summary,$(SYN_BUILD)/bond_layout/$(BOND_SYN_TOP))
	$(call synth_units,$(SYN_BUILD)/bond_layout/$(BOND_SYN_TOP))

# The stage and the top at full size without the ECC option, for the cost of the option
NO_ECC_BUILD := $(SYN_BUILD)/full_no_ecc

$(NO_ECC_BUILD)/hv_stage/hv_stage.v: $(SYN_DEPENDS) | check-flow-home
	$(call synth_run,hv_stage,$(full.list),$(@D),,,ECC_EN=0)

$(NO_ECC_BUILD)/$(SYN_TOP)/$(SYN_TOP).v: $(SYN_DEPENDS) | check-flow-home
	$(call synth_run,$(SYN_TOP),$(full.list),$(@D),$(SYN_KEPT),hv_stage,ECC_EN=0)

.PHONY: synth-no_ecc
synth-no_ecc: $(NO_ECC_BUILD)/$(SYN_TOP)/$(SYN_TOP).v $(NO_ECC_BUILD)/hv_stage/hv_stage.v
	@echo "$(SYN_TOP) at the full size without ECC, stages apart:"
	@$(call synth_summary,$(NO_ECC_BUILD)/$(SYN_TOP))
	$(call synth_units,$(NO_ECC_BUILD)/$(SYN_TOP))
	@echo "hv_stage without ECC, each of 12:"
	@$(call synth_summary,$(NO_ECC_BUILD)/hv_stage)

# Layout at the layout size. The flow's final report runs syn/signoff.tcl, and a unit passes only if
# every line of its sign-off says pass.
PNR_RESULTS = $(SYN_BUILD)/pnr/$(1)/results/asap7/$(1)/base
PNR_REPORTS = $(SYN_BUILD)/pnr/$(1)/reports/asap7/$(1)/base

define pnr_build
$(call PNR_RESULTS,$(1))/6_final.v: $(SYN_BUILD)/layout/$(1)/$(1).v $(SYN_CONFIG) syn/time_reset.tcl \
  syn/signoff.tcl syn/macro_columns.tcl syn/hold_repair.tcl
	rm -rf $(SYN_BUILD)/pnr/$(1) && mkdir -p $(SYN_BUILD)/pnr
	$$(call pnr_run,$(1),$(SYN_BUILD)/pnr/$(1)) > $(SYN_BUILD)/pnr/$(1).log 2>&1 || \
	  { rm -f $$@; tail -n 30 $(SYN_BUILD)/pnr/$(1).log; exit 1; }

.PHONY: pnr-$(1) equiv-$(1)
pnr-$(1): $(call PNR_RESULTS,$(1))/6_final.v
	@echo "$(1) at the layout size:"
	@cat $(call PNR_REPORTS,$(1))/signoff.txt
	@! grep -q FAIL $(call PNR_REPORTS,$(1))/signoff.txt

equiv-$(1): $(call PNR_RESULTS,$(1))/6_final.v
	$$(call equiv_run,$(1),$(SYN_BUILD)/layout/$(1),$$<,$(SYN_BUILD)/equiv/$(1))
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call pnr_build,$(unit))))

# The bonded block's shell at the layout size, in three layouts with flat ports: the two LLR lanes,
# join and status merge in the wrapper of their unit test, one coded-output FIFO, and the bridge,
# shell registers, lockstep check and forks together
BOND_PNR_UNITS := bond_lane_top hv_bond_enc_out_alone hv_bond_control_alone
bond_lane_top.layout_list := dv/bond_lane/bond_lane_layout.f
hv_bond_enc_out_alone.layout_list := syn/hv_bond_alone_layout.f
hv_bond_control_alone.layout_list := syn/hv_bond_alone_layout.f
BOND_PNR_DEPENDS := syn/hv_bond_alone_layout.f syn/hv_bond_alone.f syn/hv_bond_enc_out_alone.sv \
  syn/hv_bond_control_alone.sv dv/bond_lane/bond_lane_layout.f dv/bond_lane/bond_lane.f \
  dv/bond_lane/bond_lane_rtl.f dv/bond_lane/bond_lane_top.sv

$(foreach unit,$(BOND_PNR_UNITS),$(eval $(call syn_build,layout,$(unit),,synth-layout-$(unit),,\
  $($(unit).layout_list))))
$(foreach unit,$(BOND_PNR_UNITS),$(eval $(SYN_BUILD)/layout/$(unit)/$(unit).v: $(BOND_PNR_DEPENDS)))
$(foreach unit,$(BOND_PNR_UNITS),$(eval $(call pnr_build,$(unit))))

.PHONY: pnr-bond
pnr-bond: $(addprefix pnr-,$(BOND_PNR_UNITS)) $(addprefix equiv-,$(BOND_PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix equiv-,$(PNR_UNITS)) pnr-bond

# A unit's netlist of this tree against an earlier netlist of the same unit and size, named by
# EARLIER, for a change that should leave the logic as it was
define earlier_build
.PHONY: equiv-earlier-$(1)$(2)
equiv-earlier-$(1)$(2): $(SYN_BUILD)/$(3)/$(2)/$(2).v
	@test -f "$(EARLIER)" || { echo "EARLIER must name an earlier netlist of $(2) at the $(3) size"; exit 1; }
	$$(call equiv_netlists_run,$(2),$(EARLIER),$$<,$(SYN_BUILD)/equiv_earlier/$(3)/$(2))
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call earlier_build,,$(unit),full)))
$(foreach unit,$(SYN_UNITS),$(eval $(call earlier_build,layout-,$(unit),layout)))

# The same for the bonded block's bridge and shell registers alone at full size and for its three
# shell layouts at the layout size
$(foreach unit,hv_bond_apb hv_bond_regs,$(eval $(call earlier_build,,$(unit),bond)))
$(foreach unit,$(BOND_PNR_UNITS),$(eval $(call earlier_build,layout-,$(unit),layout)))

# Gate-level simulation of the layout build. The top's netlist leaves the stages out, and every
# stage instance takes the one stage netlist of synth-layout-hv_stage.
GATE_BUILD := $(SYN_BUILD)/gate
GATE_NETLISTS := $(SYN_BUILD)/layout/$(SYN_TOP)/$(SYN_TOP).v $(SYN_BUILD)/layout/hv_stage/hv_stage.v
GATE_CELLS := $(sort $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(ASAP7)/verilog/stdcell/empty.v
GATE_PROFILES := $(GATE_BUILD)/profiles.txt
GATE_TB = +incdir+dv/tb $(TB_SV) $(TB_DPI)
GATE_RTL = $(MACRO_MODELS) -f $(layout.files) -f $(CHECK_LIST) $(GATE_TB)
GATE_NETLIST = +define+HV_LAYOUT +define+HV_NETLIST $(MACRO_MODELS) rtl/prim/hv_prim_pkg.sv rtl/hv_pkg.sv \
  rtl/hv_stage_pkg.sv $(GATE_CELLS) \
  $(GATE_TOP_NETLIST) $(GATE_STAGE_NETLIST) $(GATE_TB)

# The testbench sets the top's build options, which a netlist has fixed at synthesis, so the top's
# netlist gets them back as parameters that nothing reads, at the values it was built with.
GATE_TOP_NETLIST := $(GATE_BUILD)/hv_fec_top.v
GATE_OPTIONS := ENCODER_EN STATS_EN SHORTENING_EN SOFT_EN ECC_EN
$(GATE_TOP_NETLIST): $(SYN_BUILD)/layout/$(SYN_TOP)/$(SYN_TOP).v
	@mkdir -p $(@D)
	parameters=$$(printf 'parameter bit %s = 1, ' $(GATE_OPTIONS)); \
	  sed "s/^module $(SYN_TOP)(/module $(SYN_TOP) #($${parameters%, }) (/" $< > $@
	@grep -q '^module $(SYN_TOP) #(' $@ || { echo "no module $(SYN_TOP) in $<"; rm -f $@; exit 1; }

# The top's netlist instantiates the stage with the ECC option it was built with, so the stage's
# netlist gets that parameter back in the same way
GATE_STAGE_NETLIST := $(GATE_BUILD)/hv_stage.v
$(GATE_STAGE_NETLIST): $(SYN_BUILD)/layout/hv_stage/hv_stage.v
	@mkdir -p $(@D)
	sed "s/^module hv_stage(/module hv_stage #(parameter bit ECC_EN = 1) (/" $< > $@
	@grep -q '^module hv_stage #(' $@ || { echo "no module hv_stage in $<"; rm -f $@; exit 1; }

# Plusargs of each test
GATE_SEED := 31
GATE_ARGS_test := +test=gate +seed=$(GATE_SEED) +frames=2
GATE_ARGS_xstart := +test=xstart +seed=$(GATE_SEED) +reset_cycles=1 +frames=200

$(GATE_PROFILES): $(TB_PROFILE_DIR)/manifest.tsv $(wildcard $(TB_PROFILE_DIR)/*.hex)
	@mkdir -p $(@D)
	awk -F'\t' -v dir=$(TB_PROFILE_DIR) '$$2 == "layout" { print dir "/" $$1 ".hex" }' $< > $@
	@test -s $@ || { echo "no layout-build profile in $<"; rm -f $@; exit 1; }

.PHONY: gate gate-test-rtl gate-test-netlist gate-xstart-rtl gate-xstart-netlist
gate-test-rtl gate-xstart-rtl: gate-%-rtl: $(GATE_PROFILES)
	$(call expect_pass,timeout 3600 $(call sim_run,$(GATE_RTL),tb_top,$(GATE_SEED)) \
	  $(GATE_ARGS_$*) +profiles=$(GATE_PROFILES),$(GATE_BUILD)/$*-rtl.log)
	@echo PASS

gate-test-netlist gate-xstart-netlist: gate-%-netlist: $(GATE_PROFILES) $(GATE_NETLISTS) \
  $(GATE_TOP_NETLIST) $(GATE_STAGE_NETLIST)
	$(call expect_pass,timeout 3600 $(call netlist_sim_run,$(GATE_NETLIST),tb_top,$(GATE_SEED)) \
	  $(GATE_ARGS_$*) +profiles=$(GATE_PROFILES),$(GATE_BUILD)/$*-netlist.log)
	@echo PASS

# The bonded block at the layout size: the shell's netlist of synth-layout-bond around the two
# instances, which stay RTL because they are black boxes in that synthesis. The shell's checkers
# bind to signals that its netlist no longer has, so only the instances' checkers are compiled,
# and the shell's netlist gets the build options back as the top's netlist does.
GATE_BOND_TOP_NETLIST := $(GATE_BUILD)/$(BOND_SYN_TOP).v
GATE_BOND_TB = +incdir+dv/tb +incdir+dv/bond $(TB_BOND_SV) $(TB_BOND_DPI)
GATE_BOND_RTL = $(call tb_bond_sources,bond_layout) $(TB_BOND_DPI)
GATE_BOND_NETLIST = +define+HV_LAYOUT +define+HV_NETLIST $(MACRO_MODELS) -f $(layout.files) \
  -f $(TOP_CHECK_LIST) rtl/hv_bond_pkg.sv $(GATE_CELLS) $(GATE_BOND_TOP_NETLIST) $(GATE_BOND_TB)

$(GATE_BOND_TOP_NETLIST): $(SYN_BUILD)/bond_layout/$(BOND_SYN_TOP)/$(BOND_SYN_TOP).v
	@mkdir -p $(@D)
	parameters=$$(printf 'parameter bit %s = 1, ' $(GATE_OPTIONS)); \
	  sed "s/^module $(BOND_SYN_TOP)(/module $(BOND_SYN_TOP) #($${parameters%, }) (/" $< > $@
	@grep -q '^module $(BOND_SYN_TOP) #(' $@ || { echo "no module $(BOND_SYN_TOP) in $<"; rm -f $@; exit 1; }

# Plusargs of each bonded test
GATE_BOND_SEED := 251
GATE_BOND_ARGS_test := +test=random +seed=$(GATE_BOND_SEED) +frames=2
GATE_BOND_ARGS_xstart := +test=xstart +seed=$(GATE_BOND_SEED) +reset_cycles=1 +frames=200

# The random run counts only with a framing error on one lane alone and a coded lane that stalled
# alone for 64 cycles, because its seed and length decide whether these happen
gate_bond_cases = awk '/^framing errors:/ { alone = $$3 + $$9 } \
  /^cover enc_out[01]_stall_alone / { stalls += $$3 } \
  END { printf "framing errors on one lane alone: %d, coded lane stalls alone: %d\n", alone, stalls; \
  exit !(alone > 0 && stalls > 0) }' $(1)

.PHONY: gate-bond-test-rtl gate-bond-test-netlist gate-bond-xstart-rtl gate-bond-xstart-netlist
gate-bond-test-rtl gate-bond-xstart-rtl: gate-bond-%-rtl: $(GATE_PROFILES)
	$(call expect_pass,timeout 3600 $(call sim_run,$(GATE_BOND_RTL),tb_bond_top,$(GATE_BOND_SEED)) \
	  $(GATE_BOND_ARGS_$*) +profiles=$(GATE_PROFILES),$(GATE_BUILD)/bond-$*-rtl.log)
	$(if $(filter test,$*),@$(call gate_bond_cases,$(GATE_BUILD)/bond-$*-rtl.log))
	@echo PASS

gate-bond-test-netlist gate-bond-xstart-netlist: gate-bond-%-netlist: $(GATE_PROFILES) \
  $(GATE_BOND_TOP_NETLIST)
	$(call expect_pass,timeout 3600 $(call netlist_sim_run,$(GATE_BOND_NETLIST),tb_bond_top,$(GATE_BOND_SEED)) \
	  $(GATE_BOND_ARGS_$*) +profiles=$(GATE_PROFILES),$(GATE_BUILD)/bond-$*-netlist.log)
	$(if $(filter test,$*),@$(call gate_bond_cases,$(GATE_BUILD)/bond-$*-netlist.log))
	@echo PASS

gate: gate-test-rtl gate-test-netlist gate-xstart-netlist gate-bond-test-rtl gate-bond-test-netlist \
  gate-bond-xstart-netlist
