# Formal proofs of the primitives, the SECDED code, the register file, the egress, the descriptor
# queues, the stage's record queue and window, the decoder front end and the bonded block's lane
# framer, and the checks of their SVA twins

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal

# Each proof is one task of one .sby file, named like the proof
FORMAL_FIFO := fifo_flops fifo_flops_odd fifo_ram fifo_ram_odd
FORMAL_EGRESS := egress_credit egress_credit_hard egress_lead egress_order egress_order_hard \
  egress_frame_ends egress_frame_ends_hard egress_beats egress_bits
FORMAL_RECORD_QUEUE := record_queue record_queue_layout
FORMAL_SCHED := sched_order sched_slots sched_advance
FORMAL_SECDED := secded_16 secded_32 secded_48 secded_57 secded_37
# The window's skipped and empty slots, two parts of the layout build's banks per proof
FORMAL_WINDOW := $(addprefix window_skip_,0 1 2 3 4 5 6 7 8 9 10 11) window_skip_data
# The bonded block's lane framer, and the cover run that shows its pairs complete
FORMAL_BOND_FRAMER := bond_framer bond_framer_cover
FORMAL_PROOFS := $(FORMAL_FIFO) skid_buf regs_bank_lock $(FORMAL_EGRESS) enc_desc_queue \
  $(FORMAL_RECORD_QUEUE) ingress_buffer $(FORMAL_SCHED) desc_queue_stamps $(FORMAL_SECDED) \
  $(FORMAL_WINDOW) $(FORMAL_BOND_FRAMER)
$(foreach proof,$(FORMAL_FIFO),$(eval $(proof).sby := dv/formal/hv_fifo.sby))
$(foreach proof,$(FORMAL_EGRESS),$(eval $(proof).sby := dv/formal/hv_egress.sby))
skid_buf.sby := dv/formal/hv_skid_buf.sby
regs_bank_lock.sby := dv/formal/hv_regs.sby
enc_desc_queue.sby := dv/formal/hv_enc_desc.sby
$(foreach proof,$(FORMAL_RECORD_QUEUE),$(eval $(proof).sby := dv/formal/hv_record_queue.sby))
ingress_buffer.sby := dv/formal/hv_llr_ingress.sby
$(foreach proof,$(FORMAL_SCHED),$(eval $(proof).sby := dv/formal/hv_frame_sched.sby))
desc_queue_stamps.sby := dv/formal/hv_desc_queue.sby
$(foreach proof,$(FORMAL_SECDED),$(eval $(proof).sby := dv/formal/hv_secded.sby))
$(foreach proof,$(FORMAL_WINDOW),$(eval $(proof).sby := dv/formal/hv_window_mem.sby))
$(foreach proof,$(FORMAL_BOND_FRAMER),$(eval $(proof).sby := dv/formal/hv_bond_framer.sby))

.PHONY: formal formal-sva $(addprefix formal-,$(FORMAL_PROOFS)) \
  $(addprefix formal-result-,$(FORMAL_PROOFS))

# A proof passes only when SymbiYosys reports PASS. FAIL, ERROR, UNKNOWN and a timeout all fail.
# Each proof runs as its own target with its own log, so make -j runs them side by side, and the
# summary counts the result files they leave.
formal: $(addprefix formal-result-,$(FORMAL_PROOFS))
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if grep -qx passed $(FORMAL_DIR)/$$proof.result 2> /dev/null; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "FAILED  $$proof (see $(FORMAL_DIR)/$$proof.log)"; \
	    tail -n 5 $(FORMAL_DIR)/$$proof.log | sed 's/^/    /'; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(addprefix formal-result-,$(FORMAL_PROOFS)): formal-result-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory formal-$* > $(FORMAL_DIR)/$*.log 2>&1; then \
	  result=passed; \
	else \
	  result=failed; \
	fi; \
	echo $$result > $(FORMAL_DIR)/$*.result; \
	echo "$$result  $* ($$(($$(date +%s) - start)) s)"

# The window's part proofs read one elaboration with the properties of every part, made here once
# instead of once in each of the twelve, where it took 15 of each proof's 40 CPU-seconds. Both the
# outer target and the proof depend on it, so that proofs running side by side don't build it at
# once.
FORMAL_WINDOW_PARTS := $(filter-out window_skip_data,$(FORMAL_WINDOW))
FORMAL_WINDOW_ELAB := $(FORMAL_DIR)/hv_window_mem_parts.il
FORMAL_WINDOW_SOURCES := rtl/hv_pkg.sv rtl/hv_stage_pkg.sv rtl/prim/hv_prim_pkg.sv \
  dv/formal/hv_ram_1r1w_free.sv rtl/hv_window_taps.sv rtl/hv_window_mem.sv \
  dv/formal/hv_window_mem_formal.sv
FORMAL_WINDOW_SCRIPT := read_slang -D HV_LAYOUT --top hv_window_mem_formal $(FORMAL_WINDOW_SOURCES); \
  prep -top hv_window_mem_formal; memory_map
$(addprefix formal-result-,$(FORMAL_WINDOW_PARTS)) $(addprefix formal-,$(FORMAL_WINDOW_PARTS)): \
  $(FORMAL_WINDOW_ELAB)
$(FORMAL_WINDOW_ELAB): $(FORMAL_WINDOW_SOURCES)
	@mkdir -p $(FORMAL_DIR)
	yosys -ql $(@:.il=.log) -p '$(FORMAL_WINDOW_SCRIPT); write_rtlil $@.tmp'
	mv $@.tmp $@

# yosys-abc hangs on a long TMPDIR
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@command -v $(SBY) > /dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp timeout 900 $(SBY) -f $($*.sby) -d $(FORMAL_DIR)/$* $*
	@grep -q '^PASS' $(FORMAL_DIR)/$*/status || { cat $(FORMAL_DIR)/$*/status; exit 1; }

# SVA twins: lint with the checkers, then the unit tests with the twins bound, in Verilator and in
# the simulator
FORMAL_PRIM_TWINS := rtl/check/hv_fifo_formal_checker.sv rtl/check/hv_skid_buf_formal_checker.sv \
  rtl/check/hv_prim_formal_binds.sv
FORMAL_REGS_TWINS := rtl/check/hv_regs_formal_checker.sv rtl/check/hv_regs_formal_binds.sv
FORMAL_EGRESS_TWINS := rtl/check/hv_egress_formal_checker.sv rtl/check/hv_egress_formal_binds.sv
FORMAL_ENC_TWINS := rtl/check/hv_enc_desc_formal_checker.sv rtl/check/hv_enc_desc_formal_binds.sv
FORMAL_QUEUE_TWINS := rtl/check/hv_record_queue_formal_checker.sv \
  rtl/check/hv_record_queue_formal_binds.sv
FORMAL_INGRESS_TWINS := rtl/check/hv_llr_ingress_formal_checker.sv \
  rtl/check/hv_llr_ingress_formal_binds.sv
# The shared descriptor queue's twin runs in both the scheduler and the encoder testbench
FORMAL_DESC_QUEUE_TWINS := rtl/check/hv_desc_queue_formal_checker.sv \
  rtl/check/hv_desc_queue_formal_binds.sv
FORMAL_SCHED_TWINS := rtl/check/hv_frame_sched_formal_checker.sv \
  rtl/check/hv_frame_sched_formal_binds.sv $(FORMAL_INGRESS_TWINS) $(FORMAL_DESC_QUEUE_TWINS)
# The SECDED twin is instantiated in its own testbench, which draws the data and the flips
FORMAL_SECDED_TWINS := rtl/check/hv_secded_formal_checker.sv
FORMAL_WINDOW_TWINS := rtl/check/hv_window_mem_formal_checker.sv rtl/check/hv_window_mem_formal_binds.sv
FORMAL_TWINS := $(FORMAL_PRIM_TWINS) $(FORMAL_REGS_TWINS) $(FORMAL_EGRESS_TWINS) $(FORMAL_ENC_TWINS) \
  $(FORMAL_QUEUE_TWINS) $(FORMAL_SCHED_TWINS) $(FORMAL_SECDED_TWINS) $(FORMAL_WINDOW_TWINS)
# Each unit with the primitive checkers and its own, so that checkers of units still being written
# stay out of these builds
FORMAL_PRIM_CHECKERS := rtl/check/hv_ram_1r1w_checker.sv rtl/check/hv_fifo_checker.sv \
  rtl/check/hv_skid_buf_checker.sv rtl/check/hv_prim_binds.sv
FORMAL_CHECKS := $(MACRO_MODELS) -f $(PRIM_LIST) $(FORMAL_PRIM_CHECKERS) $(FORMAL_PRIM_TWINS)
# The lint wrappers' lists bring the primitives themselves
FORMAL_WRAPPER_CHECKS := $(MACRO_MODELS) $(FORMAL_PRIM_CHECKERS) $(FORMAL_PRIM_TWINS)
FORMAL_REGS_CHECKS := rtl/check/hv_regs_checker.sv rtl/check/hv_ecc_regs_checker.sv \
  rtl/check/hv_regs_binds.sv $(FORMAL_REGS_TWINS)
FORMAL_BACK_CHECKS := rtl/check/hv_syndrome_checker.sv rtl/check/hv_egress_checker.sv \
  rtl/check/hv_back_binds.sv $(FORMAL_EGRESS_TWINS)
FORMAL_ENC_CHECKS := rtl/check/hv_encoder_checker.sv rtl/check/hv_encoder_binds.sv $(FORMAL_ENC_TWINS) \
  $(FORMAL_DESC_QUEUE_TWINS)
FORMAL_SVA_DIR := $(FORMAL_DIR)/sva
FORMAL_SVA_SEED := 1
FORMAL_PRIM_SOURCES := $(FORMAL_CHECKS) -f dv/prim/tb_prim_fifo.f
FORMAL_REGS_SOURCES := dv/regs/tb_regs.vlt $(FORMAL_CHECKS) $(FORMAL_REGS_CHECKS) \
  -f dv/regs/tb_regs.f
FORMAL_BACK_SOURCES := $(FORMAL_CHECKS) -f dv/back/tb_back.f $(FORMAL_BACK_CHECKS)
FORMAL_BACK_FULL := +profiles=$(FORMAL_SVA_DIR)/profiles-full.txt
FORMAL_BACK_LAYOUT := +profiles=$(FORMAL_SVA_DIR)/profiles-layout.txt
FORMAL_BACK_LAYOUT_SOURCES := +define+HV_LAYOUT $(FORMAL_BACK_SOURCES)
FORMAL_ENC_SOURCES := $(FORMAL_CHECKS) -f dv/enc/tb_enc.f $(FORMAL_ENC_CHECKS)
FORMAL_ENC_C := $(ENC_CFLAGS) $(ENC_DPI)
FORMAL_ENC_DPI := -Idv/model $(ENC_DPI)
FORMAL_ENC_RUN := +seed=$(FORMAL_SVA_SEED) +frames=$(ENC_SIM_FRAMES) \
  +profiles=$(FORMAL_SVA_DIR)/profiles-enc.txt
FORMAL_QUEUE_LINT := rtl/hv_pkg.sv rtl/hv_stage_pkg.sv rtl/hv_record_queue.sv $(FORMAL_QUEUE_TWINS)
FORMAL_WINDOW_LINT := rtl/hv_pkg.sv rtl/hv_stage_pkg.sv -f $(PRIM_LIST) rtl/hv_window_taps.sv \
  rtl/hv_window_mem.sv $(FORMAL_WINDOW_TWINS)
FORMAL_SCHED_SOURCES := $(SCHED_SOURCES) $(FORMAL_SCHED_TWINS)
FORMAL_SECDED_SOURCES := rtl/prim/hv_prim_pkg.sv \
  rtl/prim/hv_secded_encode.sv rtl/prim/hv_secded_decode.sv dv/prim/tb_prim_pkg.sv \
  $(FORMAL_SECDED_TWINS) dv/formal/tb_secded_lane.sv dv/formal/tb_secded.sv
# The stage testbench with the record queue and window twins, built by blocks like its own test
FORMAL_STAGE_SOURCES = $(MACRO_MODELS) -f $($(1).files) -f $(CHECK_LIST) $(FORMAL_QUEUE_TWINS) \
  $(FORMAL_WINDOW_TWINS) -f dv/stage/tb_stage.f
FORMAL_STAGE_RUN := +seed=$(FORMAL_SVA_SEED) +profiles=$(FORMAL_SVA_DIR)/profiles-stage.txt

# The register file, the record queue, the window and the LLR ingress have no flat wrapper, so their
# twins are linted alone or inside a testbench, and only messages about the twins count.
formal-sva: $(STAGE_DPI_LIBRARY).so
	@mkdir -p $(FORMAL_SVA_DIR)
	$(VERIBLE_FORMAT) --verify --inplace $(FORMAL_TWINS) rtl/check/hv_skid_buf_checker.sv \
	  $(sort $(wildcard dv/formal/*.sv))
	for params in "" "-GDEPTH=300 -GWIDTH=16" "-GDEPTH=50 -GWIDTH=100"; do \
	  $(VERILATOR) --lint-only -Wall --quiet --top-module hv_fifo $$params $(LINT_WAIVERS) \
	    $(FORMAL_CHECKS); \
	  $(SLANG) $(SLANG_FLAGS) --top hv_fifo $$params $(FORMAL_CHECKS); \
	done
	$(VERILATOR) --lint-only -Wall --quiet --top-module hv_skid_buf $(LINT_WAIVERS) \
	  $(FORMAL_CHECKS)
	$(SLANG) $(SLANG_FLAGS) --top hv_skid_buf $(FORMAL_CHECKS)
	$(VERILATOR) --lint-only -Wall --quiet --timing --top-module tb_secded $(LINT_WAIVERS) \
	  $(FORMAL_SECDED_SOURCES)
	$(SLANG) $(SLANG_FLAGS) --top tb_secded $(filter-out %.vlt,$(FORMAL_SECDED_SOURCES))
	for define in "" +define+HV_LAYOUT; do \
	  for soft in 1 0; do \
	    $(VERILATOR) --lint-only -Wall --quiet $$define -GSOFT_EN=$$soft --top-module back_lint_top \
	      $(LINT_WAIVERS) dv/back/back_lint.vlt $(FORMAL_WRAPPER_CHECKS) -f dv/back/back_lint.f \
	      $(FORMAL_BACK_CHECKS); \
	    $(SLANG) $(SLANG_FLAGS) $$define -G SOFT_EN=$$soft --top back_lint_top $(FORMAL_WRAPPER_CHECKS) \
	      -f dv/back/back_lint.f $(FORMAL_BACK_CHECKS); \
	  done; \
	done
	for define in "" +define+HV_LAYOUT; do \
	  $(VERILATOR) --lint-only -Wall --quiet $$define --top-module enc_lint_top $(LINT_WAIVERS) \
	    dv/enc/enc_lint.vlt $(FORMAL_WRAPPER_CHECKS) -f dv/enc/enc_lint.f $(FORMAL_ENC_CHECKS); \
	  $(SLANG) $(SLANG_FLAGS) $$define --top enc_lint_top $(FORMAL_WRAPPER_CHECKS) \
	    -f dv/enc/enc_lint.f $(FORMAL_ENC_CHECKS); \
	done
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_regs $(LINT_WAIVERS) \
	  $(FORMAL_REGS_SOURCES) > $(FORMAL_SVA_DIR)/regs-lint.log 2>&1 || true
	! grep -A4 -E '^%(Warning|Error).*_formal_' $(FORMAL_SVA_DIR)/regs-lint.log
	$(SLANG) $(SLANG_FLAGS) --top tb_regs $(filter-out %.vlt,$(FORMAL_REGS_SOURCES)) \
	  > $(FORMAL_SVA_DIR)/regs-slang.log 2>&1 || true
	! grep -A2 -E '_formal_[a-z]+\.sv:[0-9]+' $(FORMAL_SVA_DIR)/regs-slang.log
	$(VERILATOR) --lint-only -Wall --top-module hv_record_queue $(LINT_WAIVERS) \
	  $(FORMAL_QUEUE_LINT) > $(FORMAL_SVA_DIR)/record-queue-lint.log 2>&1 || true
	! grep -A4 -E '^%(Warning|Error).*_formal_' $(FORMAL_SVA_DIR)/record-queue-lint.log
	$(SLANG) $(SLANG_FLAGS) --top hv_record_queue $(FORMAL_QUEUE_LINT)
	$(VERILATOR) --lint-only -Wall --top-module hv_window_mem $(LINT_WAIVERS) \
	  $(FORMAL_WINDOW_LINT) > $(FORMAL_SVA_DIR)/window-lint.log 2>&1 || true
	! grep -A4 -E '^%(Warning|Error).*_formal_' $(FORMAL_SVA_DIR)/window-lint.log
	$(SLANG) $(SLANG_FLAGS) --top hv_window_mem $(FORMAL_WINDOW_LINT)
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_sched $(LINT_WAIVERS) \
	  $(FORMAL_SCHED_SOURCES) > $(FORMAL_SVA_DIR)/sched-lint.log 2>&1 || true
	! grep -A4 -E '^%(Warning|Error).*_formal_' $(FORMAL_SVA_DIR)/sched-lint.log
	$(SLANG) $(SLANG_FLAGS) --top tb_sched $(FORMAL_SCHED_SOURCES) \
	  > $(FORMAL_SVA_DIR)/sched-slang.log 2>&1 || true
	! grep -A2 -E '_formal_[a-z]+\.sv:[0-9]+' $(FORMAL_SVA_DIR)/sched-slang.log
	$(call formal_sva_run,prim,$(FORMAL_PRIM_SOURCES),tb_prim_fifo,,,)
	$(call formal_sva_run,secded,$(FORMAL_SECDED_SOURCES),tb_secded,,,)
	$(call formal_sva_run,regs,$(FORMAL_REGS_SOURCES),tb_regs,,,)
	@printf '%s\n' $(BACK_PROFILES_FULL) > $(FORMAL_SVA_DIR)/profiles-full.txt
	@printf '%s\n' $(BACK_PROFILES_LAYOUT) > $(FORMAL_SVA_DIR)/profiles-layout.txt
	$(call formal_sva_run,back,$(FORMAL_BACK_SOURCES),tb_back,$(FORMAL_BACK_FULL),,)
	$(call formal_sva_run,back-layout,$(FORMAL_BACK_LAYOUT_SOURCES),tb_back,$(FORMAL_BACK_LAYOUT),,)
	$(call expect_pass,$(call formal_sva_sim,back-no-soft,-GSOFT_EN=0 $(FORMAL_BACK_SOURCES),tb_back, \
	  $(FORMAL_BACK_FULL),,),$(FORMAL_SVA_DIR)/back-no-soft-sim.log)
	@printf '%s\n' $(ENC_PROFILES_FULL) > $(FORMAL_SVA_DIR)/profiles-enc.txt
	$(call formal_sva_run,enc,$(FORMAL_ENC_SOURCES),tb_enc,$(FORMAL_ENC_RUN),$(FORMAL_ENC_C),$(FORMAL_ENC_DPI))
	$(call formal_sva_run,sched,$(FORMAL_SCHED_SOURCES),tb_sched,,,)
	@printf '%s\n' $(STAGE_PROFILES) > $(FORMAL_SVA_DIR)/profiles-stage.txt
	{ $(VERILATOR) $(STAGE_VERILATOR_FLAGS) -j $(JOBS) --Mdir $(FORMAL_SVA_DIR)/stage-layout \
	    --top-module tb_stage dv/stage/tb_stage.vlt \
	    $(call FORMAL_STAGE_SOURCES,layout) $(STAGE_DPI) && \
	  $(MAKE) -j $(JOBS) -C $(FORMAL_SVA_DIR)/stage-layout -f Vtb_stage_hier.mk hier_build \
	    $(STAGE_OPT); } > $(FORMAL_SVA_DIR)/stage-layout-build.log 2>&1 \
	  || { tail -n 40 $(FORMAL_SVA_DIR)/stage-layout-build.log; exit 1; }
	$(call expect_pass,$(call verilator_run,$(FORMAL_SVA_DIR)/stage-layout,tb_stage,$(FORMAL_SVA_SEED)) \
	  $(FORMAL_STAGE_RUN),$(FORMAL_SVA_DIR)/stage-layout-verilator.log)
	$(call expect_pass,$(call sim_run,$(call FORMAL_STAGE_SOURCES,full) -sv_lib $(STAGE_DPI_LIBRARY) \
	  +short $(FORMAL_STAGE_RUN),tb_stage,$(FORMAL_SVA_SEED)),$(FORMAL_SVA_DIR)/stage-sim.log)
	@echo PASS

# $(call formal_sva_run,NAME,SOURCES,TOP,PLUSARGS,VERILATOR_EXTRA,SIMULATOR_EXTRA)
formal_sva_verilator = $(call verilator_run,$(FORMAL_SVA_DIR)/$(1),$(3),$(FORMAL_SVA_SEED)) $(4)
formal_sva_sim = $(call sim_run,$(filter-out %.vlt,$(2)) $(6),$(3),$(FORMAL_SVA_SEED)) $(4)

define formal_sva_run
	$(call verilator_binary,$(2) $(5),$(3),$(FORMAL_SVA_DIR)/$(1)) > $(FORMAL_SVA_DIR)/$(1)-build.log \
	  2>&1 || { cat $(FORMAL_SVA_DIR)/$(1)-build.log; exit 1; }
	$(call expect_pass,$(call formal_sva_verilator,$(1),$(2),$(3),$(4)),$(FORMAL_SVA_DIR)/$(1)-verilator.log)
	$(call expect_pass,$(call formal_sva_sim,$(1),$(2),$(3),$(4),$(5),$(6)),$(FORMAL_SVA_DIR)/$(1)-sim.log)
endef
