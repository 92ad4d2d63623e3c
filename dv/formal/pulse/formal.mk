FORMAL_PULSE_BUILD := $(BUILD)/formal_pulse
FORMAL_PULSE_TASKS := prove prove_two cover

.PHONY: formal-pulse
formal-pulse:
	@rm -rf $(addprefix $(FORMAL_PULSE_BUILD)/pulse_,$(FORMAL_PULSE_TASKS))
	@mkdir -p $(FORMAL_PULSE_BUILD)
	cd dv/formal/pulse && TMPDIR=/tmp sby -f -j 3 --prefix $(abspath $(FORMAL_PULSE_BUILD))/pulse pulse.sby $(FORMAL_PULSE_TASKS) \
	  > $(abspath $(FORMAL_PULSE_BUILD))/sby.log 2>&1 \
	  || { tail -n 30 $(FORMAL_PULSE_BUILD)/sby.log; echo "FAIL: formal-pulse, see $(FORMAL_PULSE_BUILD)/sby.log"; exit 1; }
	@for task in $(FORMAL_PULSE_TASKS); do \
	  grep -q "^PASS" $(FORMAL_PULSE_BUILD)/pulse_$$task/status \
	    || { echo "FAIL: formal-pulse $$task ended in $$(cat $(FORMAL_PULSE_BUILD)/pulse_$$task/status 2>/dev/null || echo 'no status')"; exit 1; }; \
	done
	@echo "formal-pulse passed: k-induction of depth $$(sed -n 's/^prove: depth //p' dv/formal/pulse/pulse.sby), every cover reached within $$(sed -n 's/^cover: depth //p' dv/formal/pulse/pulse.sby) clocks"

FORMAL_TARGETS += formal-pulse
