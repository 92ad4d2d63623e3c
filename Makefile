SHELL := /bin/bash
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
BUILD := build
export VERILATOR SLANG PYTHON BUILD

# PROCESS KIT
PDK_ROOT ?= /opt/pdk
KIT := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_LIB_SLOW := $(KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef
STD_LEF := $(KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SRAM_MACROS := RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist
SRAM_MODEL_DIR := $(KIT)/sg13g2_sram/verilog
SRAM_MODELS := $(foreach macro,$(SRAM_MACROS),$(SRAM_MODEL_DIR)/$(macro).v) \
  $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
SRAM_LIBS_SLOW := $(foreach macro,$(SRAM_MACROS),$(KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
SRAM_LEFS := $(foreach macro,$(SRAM_MACROS),$(KIT)/sg13g2_sram/lef/$(macro).lef)
export PDK_ROOT

include tools/tools.mk
include $(wildcard tools/layout.mk tools/equivalence.mk)

# SHIPPED BUILDS
# Each build has its top and file list of the same name in LIST_DIR.
BUILDS := ub_llrf_small ub_llrf_large
LIST_DIR := rtl
PARAMETER_TOP := ub_llrf
PARAMETER_LIST := $(LIST_DIR)/ub_llrf_small.f
LINT_DIR := rtl/lint
SDC := syn/ub_llrf.sdc

# TEST FRAGMENTS
UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TARGETS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)
include $(sort $(wildcard dv/formal/*/formal.mk))
include $(wildcard dv/mutants/mutants.mk)

# The reference model checks itself against its own closed-form cases.
MODEL_TARGETS := test-model

.PHONY: ci lint elab test formal synth model check-tools clean help

ci:
	@status=0; \
	for step in check-tools lint elab test formal mutants coverage; do \
	  $(MAKE) -k --no-print-directory $$step || status=1; \
	done; \
	exit $$status

help:
	@echo "ci      lint, elab, test, formal, mutants and coverage"
	@echo "lint    Verilator and slang on $(BUILDS)"
	@echo "elab    synthesis reads every build and refuses latches, loops and bad drivers"
	@echo "test    unit and top-level tests: $(words $(UNIT_TESTS) $(TOP_TESTS)) targets"
	@echo "formal  proofs: $(words $(FORMAL_TARGETS)) targets"
	@echo "synth   slow-corner synthesis of every build into $(BUILD)/syn"
	@echo "pnr     layout of every unit at both corners, outside CI"
	@echo "equiv   routed units proved equal to their RTL, outside CI"

check-tools:
	@missing=0; \
	for tool in $(VERILATOR) $(SLANG) $(PYTHON) sby yosys $(UB_CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; missing=1; }; \
	done; \
	exit $$missing

# LINT
# The design logic is linted as synthesis sees it, without assertions, and
# then once more with assertions, where one waiver covers the reset that
# their disable clause reads.
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_ASSERT := $(addprefix lint-assert-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
# The unit tops that synthesis and layout take at the large build's parameters
LINT_WRAPPERS := $(addprefix lint-wrapper-,$(basename $(notdir $(wildcard syn/units/*.f))))
.PHONY: $(LINT_VERILATOR) $(LINT_ASSERT) $(LINT_SLANG) $(LINT_WRAPPERS)

lint: $(LINT_VERILATOR) $(LINT_ASSERT) $(LINT_SLANG) $(LINT_WRAPPERS)
	@echo "lint passed: $(BUILDS) $(patsubst lint-wrapper-%,%,$(LINT_WRAPPERS))"

$(LINT_WRAPPERS): lint-wrapper-%: syn/units/%.f
	@echo "verilator $*"
	@$(VERILATOR) --quiet --lint-only -Wall -DUB_NO_ASSERT \
	  $(LINT_DIR)/verilator.vlt $(LINT_DIR)/verilator_noassert.vlt -F syn/units/$*.f --top-module $*

$(LINT_VERILATOR): lint-verilator-%: $(LIST_DIR)/%.f
	@echo "verilator $*"
	@$(VERILATOR) --quiet --lint-only -Wall -DUB_NO_ASSERT \
	  $(LINT_DIR)/verilator.vlt $(LINT_DIR)/verilator_noassert.vlt -F $(LIST_DIR)/$*.f --top-module $*

$(LINT_ASSERT): lint-assert-%: $(LIST_DIR)/%.f
	@echo "verilator $* with assertions"
	@$(VERILATOR) --quiet --lint-only -Wall --assert \
	  $(LINT_DIR)/verilator.vlt $(LINT_DIR)/verilator_assert.vlt -F $(LIST_DIR)/$*.f --top-module $*

$(LINT_SLANG): lint-slang-%: $(LIST_DIR)/%.f
	@echo "slang $*"
	@$(SLANG) -q -f $(LINT_DIR)/slang.f -F $(LIST_DIR)/$*.f --top $*

# ELABORATION
ELAB := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB) test-build-params

# Every build holds the capture RAM, so elaboration reads it as the SRAM macros.
$(ELAB) test-build-params: UB_ELAB_SRAM := 1

elab: $(ELAB) test-build-params
	@echo "elab passed: $(BUILDS)"

$(ELAB): elab-%: $(LIST_DIR)/%.f
	$(call ub_elab_lint,$(LIST_DIR)/$*.f,$*,$(BUILD)/elab/$*.log,)

# Every channel count but 3 and 6 must stop elaboration. Each reader is also
# given both legal counts, so the refusal is known to come from the check.
PARAMETER_PATTERN := NUM_CHANNELS

test-build-params: $(PARAMETER_LIST)
	@for channels in 3 6; do \
	  echo "slang $(PARAMETER_TOP) NUM_CHANNELS=$$channels"; \
	  $(SLANG) -q -F $(PARAMETER_LIST) --top $(PARAMETER_TOP) -G NUM_CHANNELS=$$channels || exit 1; \
	  echo "verilator $(PARAMETER_TOP) NUM_CHANNELS=$$channels"; \
	  $(VERILATOR) --quiet --lint-only -Wno-lint -Wno-style -DUB_NO_ASSERT -F $(PARAMETER_LIST) \
	    --top-module $(PARAMETER_TOP) -GNUM_CHANNELS=$$channels || exit 1; \
	done
	@mkdir -p $(BUILD)/elab
	@echo "slang $(PARAMETER_TOP) NUM_CHANNELS=4, expecting refusal"
	@! $(SLANG) -q -F $(PARAMETER_LIST) --top $(PARAMETER_TOP) -G NUM_CHANNELS=4 \
	  > $(BUILD)/elab/params_slang.log 2>&1 \
	  || { cat $(BUILD)/elab/params_slang.log; echo "FAIL: slang accepted NUM_CHANNELS=4"; exit 1; }
	@grep -E 'error: .*$(PARAMETER_PATTERN)' $(BUILD)/elab/params_slang.log \
	  || { cat $(BUILD)/elab/params_slang.log; echo "FAIL: slang refused NUM_CHANNELS=4 for another reason"; exit 1; }
	@echo "verilator $(PARAMETER_TOP) NUM_CHANNELS=4, expecting refusal"
	@! $(VERILATOR) --quiet --lint-only -Wno-lint -Wno-style -DUB_NO_ASSERT -F $(PARAMETER_LIST) \
	  --top-module $(PARAMETER_TOP) -GNUM_CHANNELS=4 > $(BUILD)/elab/params_verilator.log 2>&1 \
	  || { cat $(BUILD)/elab/params_verilator.log; echo "FAIL: Verilator accepted NUM_CHANNELS=4"; exit 1; }
	@grep -E '^%(Error|Warning-USERERROR).*$(PARAMETER_PATTERN)' $(BUILD)/elab/params_verilator.log \
	  || { cat $(BUILD)/elab/params_verilator.log; echo "FAIL: Verilator refused NUM_CHANNELS=4 for another reason"; exit 1; }
	$(call ub_elab_lint,$(PARAMETER_LIST),$(PARAMETER_TOP),$(BUILD)/elab/params_3.log,-G NUM_CHANNELS=3)
	$(call ub_elab_lint,$(PARAMETER_LIST),$(PARAMETER_TOP),$(BUILD)/elab/params_6.log,-G NUM_CHANNELS=6)
	$(call ub_elab_refused,$(PARAMETER_LIST),$(PARAMETER_TOP),$(BUILD)/elab/params_4.log,-G NUM_CHANNELS=4,$(PARAMETER_PATTERN))
	@echo "test-build-params passed"

# TESTS
# One failing target hides no other, and the last line counts them all.
test:
	@$(SHELL) dv/scripts/run_targets.sh "$(MAKE)" $(BUILD)/logs/test.log $(UNIT_TESTS) $(TOP_TESTS)

formal:
	@$(SHELL) dv/scripts/run_targets.sh "$(MAKE)" $(BUILD)/logs/formal.log $(FORMAL_TARGETS)

model:
	@$(SHELL) dv/scripts/run_targets.sh "$(MAKE)" $(BUILD)/logs/model.log $(MODEL_TARGETS)

# SYNTHESIS
SYNTH := $(addprefix synth-,$(BUILDS))
.PHONY: $(SYNTH)

synth: $(SYNTH)

include $(wildcard syn/units/units.mk)

# The builds, the channel, the capture unit, the feedforward table and the
# pulse sequencer hold SRAM.
SYNTH_SRAM_UNITS := ub_llrf_small ub_channel ub_capture ub_ff_table ub_pulse_seq
$(SYNTH) $(addprefix synth-unit-,$(SYNTH_SRAM_UNITS)): UB_ELAB_SRAM := 1

$(SYNTH): synth-%: $(LIST_DIR)/%.f $(SDC)
	$(call ub_synth,$(LIST_DIR)/$*.f,$*,$(BUILD)/syn/$*,$(SDC))

# LAYOUT AND GATE LEVEL
# Outside CI. Each unit is laid out on its own from syn/config.mk and the SDC,
# its routed netlist is proved equal to its RTL, and the synthesized builds
# run at gate level.
include $(wildcard syn/layout.mk)
include $(wildcard dv/gate/gate.mk)

clean:
	rm -rf $(BUILD)
