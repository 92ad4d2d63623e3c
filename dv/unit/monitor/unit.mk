MONITOR_SEED ?= 1

.PHONY: test-monitor
test-monitor:
	$(call ub_sim,dv/unit/monitor/files.f,tb_ub_ref_monitor,$(MONITOR_SEED),,build/monitor/sim.log)
	@grep -E "^(directed|random|reset|losses)" build/monitor/sim.log

UNIT_TESTS += test-monitor
