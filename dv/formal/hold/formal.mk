FORMAL_HOLD_BUILD := build/formal_hold
FORMAL_HOLD_TASKS := prove bmc cover

.PHONY: formal-hold
formal-hold:
	@rm -rf $(addprefix $(FORMAL_HOLD_BUILD)/hold_,$(FORMAL_HOLD_TASKS))
	@mkdir -p $(FORMAL_HOLD_BUILD)
	cd dv/formal/hold && TMPDIR=/tmp sby -f -j 2 --prefix ../../../$(FORMAL_HOLD_BUILD)/hold hold.sby $(FORMAL_HOLD_TASKS) \
	  > ../../../$(FORMAL_HOLD_BUILD)/sby.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_HOLD_BUILD)/sby.log; echo "FAIL: formal-hold, see $(FORMAL_HOLD_BUILD)/sby.log"; exit 1; }
	@for task in $(FORMAL_HOLD_TASKS); do \
	  grep -q "^PASS" $(FORMAL_HOLD_BUILD)/hold_$$task/status \
	    || { echo "FAIL: formal-hold $$task ended in $$(cat $(FORMAL_HOLD_BUILD)/hold_$$task/status 2>/dev/null || echo 'no status')"; exit 1; }; \
	done
	@echo "formal-hold passed: unbounded proof without the channel phase advance, bounded proof of $$(sed -n 's/^bmc: depth //p' dv/formal/hold/hold.sby) clocks with it, every cover reached"

FORMAL_TARGETS += formal-hold
