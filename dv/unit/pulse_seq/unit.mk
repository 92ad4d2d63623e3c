PYTHON ?= python3
PULSE_SEQ_SEED ?= 1
PULSE_SEQ_DIR := $(BUILD)/pulse_seq

.PHONY: test-pulse-seq
test-pulse-seq:
	@mkdir -p $(PULSE_SEQ_DIR)
	$(PYTHON) dv/unit/pulse_seq/gen_pulse_seq.py --seed $(PULSE_SEQ_SEED) -o $(PULSE_SEQ_DIR)/vectors.txt
	$(call ub_sim,dv/unit/pulse_seq/files.f,tb_ub_pulse_seq,$(PULSE_SEQ_SEED),+vectors=$(abspath $(PULSE_SEQ_DIR))/vectors.txt,$(PULSE_SEQ_DIR)/sim.log)
	@grep -E "^(clocks|output checks|events|reads)" $(PULSE_SEQ_DIR)/sim.log

UNIT_TESTS += test-pulse-seq
