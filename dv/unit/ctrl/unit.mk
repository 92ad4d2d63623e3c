# Channel controller, polar-to-I/Q and upconverter against the reference model

PYTHON ?= python3
CTRL_SEED ?= 1
CTRL_STIM := dv/tests/cases/ctrl_unit.stim

.PHONY: test-ctrl
test-ctrl:
	@mkdir -p build/ctrl
	$(PYTHON) dv/unit/ctrl/gen_ctrl_stim.py -o $(CTRL_STIM)
	@rm -f build/ctrl/dump.txt
	$(call ub_sim,dv/unit/ctrl/files.f,tb_ub_chan_ctrl,$(CTRL_SEED),+stim=$(CTRL_STIM) +dump=build/ctrl/dump.txt +carrier_seed=$(CTRL_SEED),build/ctrl/sim.log)
	$(PYTHON) dv/unit/ctrl/check_ctrl.py build/ctrl/dump.txt $(CTRL_STIM:.stim=.segments) | tee build/ctrl/check.log
	@tail -n 1 build/ctrl/check.log | grep -qx "TEST PASSED"

UNIT_TESTS += test-ctrl

# Repeated phase moves in amplitude/phase mode, with the limits at half scale
CTRL_PHASE_WRAP_DIR := build/ctrl-phase-wrap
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
