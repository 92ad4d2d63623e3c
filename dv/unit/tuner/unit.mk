TUNER_SEED ?= 1

.PHONY: test-tuner
test-tuner:
	$(call ub_sim,dv/unit/tuner/files.f,tb_ub_tuner,$(TUNER_SEED),,$(BUILD)/tuner/sim.log)
	@grep -E "^(pulses|scenarios)" $(BUILD)/tuner/sim.log

UNIT_TESTS += test-tuner
