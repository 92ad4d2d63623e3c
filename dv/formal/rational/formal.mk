# Rational phase invariant of the synthesizer and one ratio NCO at reduced widths

FORMAL_RATIONAL_BUILD := build/formal_rational

.PHONY: formal-rational
formal-rational:
	@mkdir -p $(FORMAL_RATIONAL_BUILD)
	cd dv/formal/rational && sby -f rational.sby -d ../../../$(FORMAL_RATIONAL_BUILD)/bmc bmc
	@grep -qw "PASS" $(FORMAL_RATIONAL_BUILD)/bmc/status

FORMAL_TARGETS += formal-rational
