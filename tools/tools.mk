# Commands of the team's own tools, included by the top-level Makefile

SYNTH ?= gatesyn
SIM ?= poppy
REQUIRED_TOOLS += $(SYNTH) $(SIM)

# Design rules of one build: no latch, combinational loop, undriven or multiply driven net.
# The macro models are trusted so that the macros stay black boxes, as they are in synthesis.
# A pass needs exit code 0, a run record that says pass, and a log without errors or warnings.
# $(call elab_check,TOP,FILELIST,PARAMETERS,MACRO_MODELS,OUTPUT) writes OUTPUT.log and OUTPUT.json
define elab_check
@mkdir -p $(dir $(5)) && rm -f $(5).log $(5).json
$(SYNTH) --run-record $(5).json lint --top $(1) --rules chip --no-latches $(addprefix --ours ,$(4)) $(addprefix -G ,$(3)) -f $(2) > $(5).log 2>&1 || { cat $(5).log; exit 1; }
@! grep -E '^(ERROR|Warning)' $(5).log
@grep -q '"end": "pass"' $(5).json || { echo "$(5).json: the run record does not say pass"; exit 1; }
endef

# Compile and run a testbench in the simulator, four-state, assertions on; exits non-zero on $error,
# $fatal or a failed assertion.
# $(call sim_run,SOURCES,TOP,SEED)
sim_run = $(SIM) sim $(1) --top $(2) --seed $(3)
