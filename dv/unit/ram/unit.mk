RAM_SEED ?= 1

# The wrapper runs once on its behavioral model and once mapped to the kit's
# SRAM macros, read from the kit where it is installed, in each geometry that
# the design uses.
RAM_WIDE := -G DEPTH=2048 -G ADDR_W=11 -G DATA_W=64
RAM_WIDE_MODELS := $(sort $(SRAM_MODELS) $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_2048x64_c2_bm_bist.v)
RAM_PULSE := -G DEPTH=256 -G ADDR_W=8 -G DATA_W=64
RAM_PULSE_MODELS := $(sort $(SRAM_MODELS) $(SRAM_MODEL_DIR)/RM_IHPSG13_1P_256x64_c2_bm_bist.v)

.PHONY: test-ram test-ram-macro
test-ram:
	$(call ub_sim,dv/unit/ram/files.f,tb_ub_ram_sp,$(RAM_SEED),,$(BUILD)/ram/sim.log)
	$(call ub_sim,dv/unit/ram/files.f,tb_ub_ram_sp,$(RAM_SEED),$(RAM_WIDE),$(BUILD)/ram/sim_2048x64.log)
	$(call ub_sim,dv/unit/ram/files.f,tb_ub_ram_sp,$(RAM_SEED),$(RAM_PULSE),$(BUILD)/ram/sim_256x64.log)

test-ram-macro:
	$(call ub_sim,dv/unit/ram/files_macro.f,tb_ub_ram_sp,$(RAM_SEED),$(SRAM_MODELS),$(BUILD)/ram/macro.log)
	$(call ub_sim,dv/unit/ram/files_macro.f,tb_ub_ram_sp,$(RAM_SEED),$(RAM_WIDE) $(RAM_WIDE_MODELS),$(BUILD)/ram/macro_2048x64.log)
	$(call ub_sim,dv/unit/ram/files_macro.f,tb_ub_ram_sp,$(RAM_SEED),$(RAM_PULSE) $(RAM_PULSE_MODELS),$(BUILD)/ram/macro_256x64.log)

UNIT_TESTS += test-ram test-ram-macro
