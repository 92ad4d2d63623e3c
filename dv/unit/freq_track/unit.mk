FREQ_TRACK_SEED ?= 1

.PHONY: test-freq-track
test-freq-track:
	$(call ub_sim,dv/unit/freq_track/files.f,tb_ub_freq_track,$(FREQ_TRACK_SEED),,$(BUILD)/freq_track/sim.log)
	@grep -E "^(completions|clears|in-window|window edge)" $(BUILD)/freq_track/sim.log

UNIT_TESTS += test-freq-track
