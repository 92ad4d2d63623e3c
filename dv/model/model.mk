ifndef UB_MODEL_MK
UB_MODEL_MK := 1

PYTHON ?= python3
MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/ub_model/*.py)

UNIT_TESTS += test-model

.PHONY: test-model
test-model:
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/test_model.py

$(MODEL_BUILD)/top_expect.svh: $(MODEL_DIR)/gen_top_expect.py $(MODEL_SOURCES) dv/tests/cases/top_loop.json \
  dv/tests/cases/top_sel.json dv/tests/cases/top_ff.json dv/tests/cases/top_vsum.json dv/tests/cases/top_pulse.json
	@mkdir -p $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/gen_top_expect.py dv/tests/cases/top_loop.json $(MODEL_BUILD)

endif
