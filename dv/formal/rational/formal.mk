FORMAL_RATIONAL_BUILD := build/formal_rational
FORMAL_RATIONAL_TASKS := bmc cover step step_cover second second_cover

.PHONY: formal-rational
formal-rational:
	@rm -rf $(addprefix $(FORMAL_RATIONAL_BUILD)/rational_,$(FORMAL_RATIONAL_TASKS))
	@mkdir -p $(FORMAL_RATIONAL_BUILD)
	cd dv/formal/rational && TMPDIR=/tmp sby -f -j 2 --prefix ../../../$(FORMAL_RATIONAL_BUILD)/rational \
	  rational.sby $(FORMAL_RATIONAL_TASKS) > ../../../$(FORMAL_RATIONAL_BUILD)/sby.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_RATIONAL_BUILD)/sby.log; echo "FAIL: formal-rational, see $(FORMAL_RATIONAL_BUILD)/sby.log"; exit 1; }
	@for task in $(FORMAL_RATIONAL_TASKS); do \
	  grep -q "^PASS" $(FORMAL_RATIONAL_BUILD)/rational_$$task/status \
	    || { echo "FAIL: formal-rational $$task ended in $$(cat $(FORMAL_RATIONAL_BUILD)/rational_$$task/status 2>/dev/null || echo 'no status')"; exit 1; }; \
	done
	@echo "formal-rational passed: bounded proofs of 48 clocks (free), 49 clocks (rotator step under a load) and 67 clocks (second load), every cover reached"

FORMAL_TARGETS += formal-rational
