REGFILE_SEED ?= 1

.PHONY: test-regfile
test-regfile:
	$(call ub_sim,dv/unit/regfile/files.f,tb_ub_regfile,$(REGFILE_SEED),-G NUM_CHANNELS=3,$(BUILD)/regfile/small.log)
	$(call ub_sim,dv/unit/regfile/files.f,tb_ub_regfile,$(REGFILE_SEED),-G NUM_CHANNELS=6,$(BUILD)/regfile/large.log)

UNIT_TESTS += test-regfile
