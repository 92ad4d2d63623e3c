# Team tool commands, included by the top Makefile

SIMULATOR := poppy

# Compile and run one testbench in the simulator from a random initial state.
# $(1) file list, $(2) top module, $(3) seed, $(4) extra arguments, $(5) log file
define ub_sim
	@mkdir -p $(dir $(5))
	@echo "sim $(2) seed $(3) -> $(5)"
	@$(SIMULATOR) sim -F $(1) --top $(2) --seed $(3) -initreg random:$(3) $(4) > $(5) 2>&1 \
	  || { tail -n 40 $(5); echo "FAIL: $(2) seed $(3)"; exit 1; }
	@tail -n 1 $(5) | grep -qx "TEST PASSED" \
	  || { tail -n 40 $(5); echo "FAIL: $(2) seed $(3) ended without its pass line"; exit 1; }
endef
