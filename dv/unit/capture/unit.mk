CAPTURE_SEED ?= 1

.PHONY: test-capture
test-capture:
	$(call ub_sim,dv/unit/capture/files.f,tb_ub_capture,$(CAPTURE_SEED),,$(BUILD)/capture/sim.log)
	@grep -E "^(freezes|words checked|reads|frames|trips)" $(BUILD)/capture/sim.log

UNIT_TESTS += test-capture
