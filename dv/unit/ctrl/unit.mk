# Channel controller, polar-to-I/Q and upconverter against the reference model

PYTHON ?= python3
CTRL_SEED ?= 1
CTRL_STIM := dv/tests/cases/ctrl_unit.stim

.PHONY: test-ctrl
test-ctrl:
	@mkdir -p $(BUILD)/ctrl
	$(PYTHON) dv/unit/ctrl/gen_ctrl_stim.py -o $(CTRL_STIM)
	@rm -f $(BUILD)/ctrl/dump.txt
	$(call ub_sim,dv/unit/ctrl/files.f,tb_ub_chan_ctrl,$(CTRL_SEED),+stim=$(CTRL_STIM) +dump=$(BUILD)/ctrl/dump.txt +carrier_seed=$(CTRL_SEED),$(BUILD)/ctrl/sim.log)
	$(PYTHON) dv/unit/ctrl/check_ctrl.py $(BUILD)/ctrl/dump.txt $(CTRL_STIM:.stim=.segments) | tee $(BUILD)/ctrl/check.log
	@tail -n 1 $(BUILD)/ctrl/check.log | grep -qx "TEST PASSED"

UNIT_TESTS += test-ctrl

# Repeated phase moves in amplitude/phase mode, with the limits at half scale
CTRL_PHASE_WRAP_DIR := $(BUILD)/ctrl-phase-wrap
CTRL_PHASE_WRAP_STIM := $(CTRL_PHASE_WRAP_DIR)/ctrl_phase_wrap.stim

.PHONY: test-ctrl-phase-wrap
test-ctrl-phase-wrap:
	@mkdir -p $(CTRL_PHASE_WRAP_DIR)
	$(PYTHON) dv/unit/ctrl/gen_ctrl_phase_wrap_stim.py -o $(CTRL_PHASE_WRAP_STIM)
	@rm -f $(CTRL_PHASE_WRAP_DIR)/dump.txt
	$(call ub_sim,dv/unit/ctrl/files.f,tb_ub_chan_ctrl,$(CTRL_SEED),+stim=$(CTRL_PHASE_WRAP_STIM) +dump=$(CTRL_PHASE_WRAP_DIR)/dump.txt +carrier_seed=$(CTRL_SEED),$(CTRL_PHASE_WRAP_DIR)/sim.log)
	$(PYTHON) dv/unit/ctrl/check_ctrl_phase_wrap.py $(CTRL_PHASE_WRAP_DIR)/dump.txt $(CTRL_PHASE_WRAP_STIM) $(CTRL_PHASE_WRAP_STIM:.stim=.segments) | tee $(CTRL_PHASE_WRAP_DIR)/check.log
	@tail -n 1 $(CTRL_PHASE_WRAP_DIR)/check.log | grep -qx "TEST PASSED"

UNIT_TESTS += test-ctrl-phase-wrap
