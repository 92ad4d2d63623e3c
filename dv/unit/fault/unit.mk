FAULT_SEED ?= 1

.PHONY: test-fault
test-fault:
	$(call ub_sim,dv/unit/fault/files.f,tb_ub_fault_mgr,$(FAULT_SEED),,$(BUILD)/fault/sim.log)
	@grep -E "^(trips|first causes|causes added|group trip events|re-arms|latency cases|pulsed|established)" $(BUILD)/fault/sim.log

UNIT_TESTS += test-fault

# Line and branch coverage of the fault manager from a Verilator build of the
# same bench. Every line of the unit must be reached.
FAULT_COVERAGE := $(BUILD)/fault/coverage

.PHONY: coverage-fault
coverage-fault:
	@rm -rf $(FAULT_COVERAGE)
	@mkdir -p $(FAULT_COVERAGE)
	$(VERILATOR) --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(FAULT_COVERAGE)/obj --top-module tb_ub_fault_mgr -F dv/unit/fault/files.f -o tb \
	  > $(FAULT_COVERAGE)/build.log 2>&1 || { tail -n 30 $(FAULT_COVERAGE)/build.log; exit 1; }
	cd $(FAULT_COVERAGE) && ./obj/tb +verilator+seed+$(FAULT_SEED) +verilator+rand+reset+2 > sim.log 2>&1 \
	  || { tail -n 30 sim.log; exit 1; }
	@grep -qx "TEST PASSED" $(FAULT_COVERAGE)/sim.log \
	  || { tail -n 30 $(FAULT_COVERAGE)/sim.log; echo "FAIL: coverage run without its pass line"; exit 1; }
	verilator_coverage --annotate $(FAULT_COVERAGE)/annotated --annotate-min 1 \
	  $(FAULT_COVERAGE)/coverage.dat | tail -n 2
	@test -f $(FAULT_COVERAGE)/annotated/ub_fault_mgr.sv
	@! grep -n "%00" $(FAULT_COVERAGE)/annotated/ub_fault_mgr.sv \
	  || { echo "FAIL: lines of ub_fault_mgr not reached"; exit 1; }
