# Feedforward table against the integer model of the learning law and pulse sequencer

PYTHON ?= python3
FF_TABLE_SEED ?= 1
FF_TABLE_DIR := $(BUILD)/ff_table

.PHONY: test-ff-table
test-ff-table:
	@mkdir -p $(FF_TABLE_DIR)
	$(PYTHON) dv/unit/ff_table/test_ff_law.py
	$(PYTHON) dv/unit/ff_table/gen_ff_table.py --seed $(FF_TABLE_SEED) -o $(FF_TABLE_DIR)/vectors.txt
	$(call ub_sim,dv/unit/ff_table/files.f,tb_ub_ff_table,$(FF_TABLE_SEED),+vectors=$(abspath $(FF_TABLE_DIR))/vectors.txt,$(FF_TABLE_DIR)/sim.log)
	@grep -E "^(clocks|value checks|reads|events|busy|pulsed|stops)" $(FF_TABLE_DIR)/sim.log

UNIT_TESTS += test-ff-table
