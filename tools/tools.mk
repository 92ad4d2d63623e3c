# Team tool commands, included by the top Makefile

SIMULATOR := poppy
SYNTHESIS := gatesyn

# Tools that the CI targets call
UB_CI_TOOLS := $(SIMULATOR) $(SYNTHESIS)

# Wall-clock limits in seconds, so a hung run fails instead of stalling CI
UB_SIM_TIMEOUT ?= 900
UB_ELAB_TIMEOUT ?= 600
UB_SYNTH_TIMEOUT ?= 3600

UB_THREADS ?= $(shell nproc)

# SIMULATION

# Compile and run one testbench in the simulator from a random initial state.
# $(1) file list, $(2) top module, $(3) seed, $(4) extra arguments, $(5) log file
define ub_sim
	@mkdir -p $(dir $(5))
	@test -f $(1) || { echo "FAIL: $(2) seed $(3): no file list $(1)"; exit 1; }
	@echo "sim $(2) seed $(3) -> $(5)"
	@timeout $(UB_SIM_TIMEOUT) $(SIMULATOR) sim -F $(1) --top $(2) --seed $(3) -initreg random:$(3) $(4) > $(5) 2>&1 \
	  || { status=$$?; tail -n 40 $(5); echo "FAIL: $(2) seed $(3) (exit $$status)"; exit 1; }
	@tail -n 1 $(5) | grep -qx "TEST PASSED" \
	  || { tail -n 40 $(5); echo "FAIL: $(2) seed $(3) ended without its pass line"; exit 1; }
endef

# ELABORATION CHECKS

# The design is read as synthesis reads it, with the SRAM macros as black boxes
# declared by the kit's models. Those models are trusted and their specify
# blocks are dropped (GUESS-107), so that one code is allowed and its message
# is ignored only where it names the kit's files.
# A build without SRAM (UB_ELAB_SRAM empty) is read without the macro define,
# because an unread define on the command line is refused (GUESS-116).
UB_ELAB_SRAM_OPTIONS = -D UB_SRAM_MACROS \
  $(foreach model,$(SRAM_MODELS),--ours $(model)) \
  $(foreach macro,$(SRAM_MACROS),--blackbox $(macro))
UB_ELAB_OPTIONS = --rules chip --no-latches --portable \
  $(if $(UB_ELAB_SRAM),$(UB_ELAB_SRAM_OPTIONS))

ub_elab_command = timeout $(UB_ELAB_TIMEOUT) $(SYNTHESIS) --no-guess --allow GUESS-107 \
  --run-record $(3).json lint --top $(2) $(UB_ELAB_OPTIONS) $(4) -F $(1)

# Read one build and refuse any latch, loop, undriven or multiply driven net.
# Every warning outside the kit's models counts as a finding.
# $(1) file list, $(2) top module, $(3) log file, $(4) extra options
define ub_elab_lint
	@mkdir -p $(dir $(3))
	@rm -f $(3) $(3).json
	@test -f $(1) || { echo "FAIL: elab $(2): no file list $(1)"; exit 1; }
	@echo "elab $(2) -> $(3)"
	@$(call ub_elab_command,$(1),$(2),$(3),$(4)) > $(3) 2>&1 \
	  || { status=$$?; cat $(3); echo "FAIL: elab $(2) (exit $$status)"; exit 1; }
	@grep -q '"end": "pass"' $(3).json \
	  || { cat $(3); echo "FAIL: elab $(2) did not end in a pass"; exit 1; }
	@! grep -E '^(Warning|ERROR)' $(3) | grep -v -F '$(SRAM_MODEL_DIR)/' \
	  || { echo "FAIL: elab $(2) has findings"; exit 1; }
endef

# Expect the design's own elaboration error, and no other verdict.
# $(1) file list, $(2) top module, $(3) log file, $(4) extra options, $(5) pattern of the message
define ub_elab_refused
	@mkdir -p $(dir $(3))
	@rm -f $(3) $(3).json
	@test -f $(1) || { echo "FAIL: elab $(2): no file list $(1)"; exit 1; }
	@echo "elab $(2) $(4), expecting refusal -> $(3)"
	@$(call ub_elab_command,$(1),$(2),$(3),$(4)) > $(3) 2>&1; status=$$?; \
	  if [ $$status -ne 1 ]; then cat $(3); echo "FAIL: elab $(2) $(4) exited $$status, not 1"; exit 1; fi
	@grep -q '"end": "fail"' $(3).json && grep -E '^ERROR: \[SV-001\]' $(3) | grep -q -E '$(5)' \
	  || { cat $(3); echo "FAIL: elab $(2) $(4) failed without the expected message"; exit 1; }
endef

# SYNTHESIS

# Synthesize one build at the slow corner and report its timing.
# $(1) file list, $(2) top module, $(3) output folder, $(4) SDC file
define ub_synth
	@mkdir -p $(3)
	@test -f $(1) || { echo "FAIL: synth $(2): no file list $(1)"; exit 1; }
	@echo "synth $(2) -> $(3)"
	@timeout $(UB_SYNTH_TIMEOUT) $(SYNTHESIS) --no-guess --run-record $(3)/run.json tools/synth.tcl \
	  -top $(2) -filelist $(1) -sdc $(4) -out $(3) -threads $(UB_THREADS) \
	  $(if $(UB_ELAB_SRAM),-define UB_SRAM_MACROS) -reset rst_ni \
	  $(foreach lib,$(STD_LIB_SLOW),-lib $(lib)) \
	  $(foreach lib,$(SRAM_LIBS_SLOW),-lib $(lib)) \
	  $(foreach lef,$(TECH_LEF) $(STD_LEF) $(SRAM_LEFS),-lef $(lef)) \
	  > $(3)/synth.log 2>&1 \
	  || { status=$$?; tail -n 60 $(3)/synth.log; echo "FAIL: synth $(2) (exit $$status)"; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-6]\]' $(3)/synth.log || true
	@cat $(3)/timing.txt
endef
