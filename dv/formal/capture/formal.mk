FORMAL_CAPTURE_BUILD := build/formal_capture

.PHONY: formal-capture
formal-capture:
	@rm -rf $(FORMAL_CAPTURE_BUILD)
	@mkdir -p $(FORMAL_CAPTURE_BUILD)
	cd dv/formal/capture && TMPDIR=/tmp sby -f capture.sby -d ../../../$(FORMAL_CAPTURE_BUILD)/prove prove \
	  > ../../../$(FORMAL_CAPTURE_BUILD)/prove.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_CAPTURE_BUILD)/prove.log; exit 1; }
	cd dv/formal/capture && TMPDIR=/tmp sby -f capture.sby -d ../../../$(FORMAL_CAPTURE_BUILD)/cover cover \
	  > ../../../$(FORMAL_CAPTURE_BUILD)/cover.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_CAPTURE_BUILD)/cover.log; exit 1; }
	@grep -qw "PASS" $(FORMAL_CAPTURE_BUILD)/prove/status
	@grep -qw "PASS" $(FORMAL_CAPTURE_BUILD)/cover/status
	@grep -h "DONE" $(FORMAL_CAPTURE_BUILD)/prove.log $(FORMAL_CAPTURE_BUILD)/cover.log

FORMAL_TARGETS += formal-capture
