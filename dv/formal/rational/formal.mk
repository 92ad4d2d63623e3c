# Rational phase invariant of the synthesizer and one ratio NCO at reduced widths

FORMAL_RATIONAL_BUILD := build/formal_rational

.PHONY: formal-rational
formal-rational:
	@mkdir -p $(FORMAL_RATIONAL_BUILD)
	@rm -rf $(FORMAL_RATIONAL_BUILD)/bmc $(FORMAL_RATIONAL_BUILD)/cover
	cd dv/formal/rational && sby -f rational.sby -d ../../../$(FORMAL_RATIONAL_BUILD)/bmc bmc
	@grep -q "^PASS" $(FORMAL_RATIONAL_BUILD)/bmc/status \
	  || { echo "FAIL: formal-rational bmc ended in $$(cat $(FORMAL_RATIONAL_BUILD)/bmc/status)"; exit 1; }
	cd dv/formal/rational && sby -f rational.sby -d ../../../$(FORMAL_RATIONAL_BUILD)/cover cover
	@grep -q "^PASS" $(FORMAL_RATIONAL_BUILD)/cover/status \
	  || { echo "FAIL: formal-rational cover ended in $$(cat $(FORMAL_RATIONAL_BUILD)/cover/status)"; exit 1; }

FORMAL_TARGETS += formal-rational
