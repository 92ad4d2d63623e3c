# Rational synthesizer and ratio NCOs against the exact integer model

SYNTH_BUILD := $(BUILD)/synth
SYNTH_SEED ?= 1
SYNTH_CLOCKS ?= 10000000
SYNTH_SIM_CLOCKS ?= 50000
SYNTH_SOURCES := dv/unit/synth/files.f $(shell sed -n 's|^\([^+].*\)|dv/unit/synth/\1|p' dv/unit/synth/files.f)

# The long run is compiled, because an event-driven run of 10 million clocks does not fit the
# CI budget. The simulator runs a short one from a random start state.
$(SYNTH_BUILD)/obj/tb_synth: $(SYNTH_SOURCES)
	@mkdir -p $(SYNTH_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  -F dv/unit/synth/files.f --top-module tb_synth -Mdir $(SYNTH_BUILD)/obj -o tb_synth \
	  -CFLAGS -O1 > $(SYNTH_BUILD)/compile.log 2>&1 || { tail -n 30 $(SYNTH_BUILD)/compile.log; exit 1; }

.PHONY: test-synth
test-synth: $(SYNTH_BUILD)/obj/tb_synth
	@echo "compiled run of $(SYNTH_CLOCKS) clocks -> $(SYNTH_BUILD)/long.log"
	@$(SYNTH_BUILD)/obj/tb_synth +clocks=$(SYNTH_CLOCKS) +seed=$(SYNTH_SEED) \
	  > $(SYNTH_BUILD)/long.log 2>&1 || { tail -n 30 $(SYNTH_BUILD)/long.log; exit 1; }
	@grep -v '^- ' $(SYNTH_BUILD)/long.log | tail -n 1 | grep -qx "TEST PASSED" \
	  || { tail -n 30 $(SYNTH_BUILD)/long.log; echo "FAIL: compiled tb_synth ended without its pass line"; exit 1; }
	@grep -v -e '^- ' -e "TEST PASSED" $(SYNTH_BUILD)/long.log
	$(call ub_sim,dv/unit/synth/files.f,tb_synth,$(SYNTH_SEED),+clocks=$(SYNTH_SIM_CLOCKS),$(SYNTH_BUILD)/sim.log)

UNIT_TESTS += test-synth
