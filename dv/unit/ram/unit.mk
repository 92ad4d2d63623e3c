RAM_SEED ?= 1

# The wrapper runs once on its behavioral model and once mapped to the kit's
# SRAM macros, read from the kit where it is installed.
.PHONY: test-ram test-ram-macro
test-ram:
	$(call ub_sim,dv/unit/ram/files.f,tb_ub_ram_sp,$(RAM_SEED),,$(BUILD)/ram/sim.log)

test-ram-macro:
	$(call ub_sim,dv/unit/ram/files_macro.f,tb_ub_ram_sp,$(RAM_SEED),$(SRAM_MODELS),$(BUILD)/ram/macro.log)

UNIT_TESTS += test-ram test-ram-macro
