FORMAL_GROUP_BUILD := $(BUILD)/formal_group
FORMAL_GROUP_TASKS := prove cover

.PHONY: formal-group
formal-group:
	@rm -rf $(addprefix $(FORMAL_GROUP_BUILD)/group_,$(FORMAL_GROUP_TASKS))
	@mkdir -p $(FORMAL_GROUP_BUILD)
	cd dv/formal/group && TMPDIR=/tmp sby -f -j 2 --prefix $(abspath $(FORMAL_GROUP_BUILD))/group group.sby $(FORMAL_GROUP_TASKS) \
	  > $(abspath $(FORMAL_GROUP_BUILD))/sby.log 2>&1 \
	  || { tail -n 30 $(FORMAL_GROUP_BUILD)/sby.log; echo "FAIL: formal-group, see $(FORMAL_GROUP_BUILD)/sby.log"; exit 1; }
	@for task in $(FORMAL_GROUP_TASKS); do \
	  grep -q "^PASS" $(FORMAL_GROUP_BUILD)/group_$$task/status \
	    || { echo "FAIL: formal-group $$task ended in $$(cat $(FORMAL_GROUP_BUILD)/group_$$task/status 2>/dev/null || echo 'no status')"; exit 1; }; \
	done
	@echo "formal-group passed: unbounded proof, every cover reached within $$(sed -n 's/^cover: depth //p' dv/formal/group/group.sby) clocks"

FORMAL_TARGETS += formal-group
