FORMAL_TRIP_BUILD := $(BUILD)/formal_trip

.PHONY: formal-trip
formal-trip:
	@rm -rf $(FORMAL_TRIP_BUILD)
	@mkdir -p $(FORMAL_TRIP_BUILD)
	cd dv/formal/trip && sby -f trip.sby -d ../../../$(FORMAL_TRIP_BUILD)/prove prove \
	  > ../../../$(FORMAL_TRIP_BUILD)/prove.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_TRIP_BUILD)/prove.log; exit 1; }
	cd dv/formal/trip && sby -f trip.sby -d ../../../$(FORMAL_TRIP_BUILD)/cover cover \
	  > ../../../$(FORMAL_TRIP_BUILD)/cover.log 2>&1 \
	  || { tail -n 30 ../../../$(FORMAL_TRIP_BUILD)/cover.log; exit 1; }
	@grep -qw "PASS" $(FORMAL_TRIP_BUILD)/prove/status
	@grep -qw "PASS" $(FORMAL_TRIP_BUILD)/cover/status
	@grep -h "DONE" $(FORMAL_TRIP_BUILD)/prove.log $(FORMAL_TRIP_BUILD)/cover.log

FORMAL_TARGETS += formal-trip
