.PHONY: test-header
test-header:
	@mkdir -p $(BUILD)/header
	$(PYTHON) dv/unit/header/check_header.py --build $(BUILD)/header > $(BUILD)/header/check.log 2>&1 \
	  || { cat $(BUILD)/header/check.log; exit 1; }
	@tail -n 2 $(BUILD)/header/check.log

UNIT_TESTS += test-header
