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
