.PHONY: test-header
test-header:
	@mkdir -p build/header
	$(PYTHON) dv/unit/header/check_header.py --build build/header > build/header/check.log 2>&1 \
	  || { cat build/header/check.log; exit 1; }
	@tail -n 2 build/header/check.log

UNIT_TESTS += test-header
