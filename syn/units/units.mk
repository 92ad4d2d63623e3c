# Slow-corner synthesis of each unit as its own top, against the shared SDC

SYNTH_UNITS := ub_channel ub_rational_synth ub_ref_pll ub_regfile_large ub_llrf_small

# The two parts of the large register file that are laid out
SYNTH_UNITS += ub_regfile_core_large ub_regfile_bank_chan

# Parts of the channel, so each one's worst path shows
SYNTH_UNITS += ub_frontend ub_ratio_nco ub_ddc ub_cordic_vec ub_chan_ctrl ub_upconv ub_sincos \
  ub_freq_track ub_ff_table ub_pulse_seq

# The vector sum sits between the channels, at its six-channel default
SYNTH_UNITS += ub_vsum

SYNTH_UNIT_DIR := $(BUILD)/synth_units
SYNTH_UNIT_TARGETS := $(addprefix synth-unit-,$(SYNTH_UNITS))

# A unit with a top of its own in syn/units reads that list, every other unit
# the small build's list
SYNTH_UNIT_LIST = $(if $(wildcard syn/units/$(1).f),syn/units/$(1).f,rtl/ub_llrf_small.f)

.PHONY: synth-units $(SYNTH_UNIT_TARGETS)

synth-units: $(SYNTH_UNIT_TARGETS)

# Four threads and a quarter hour per unit, so runs can share the machine
$(SYNTH_UNIT_TARGETS): UB_THREADS := 4
$(SYNTH_UNIT_TARGETS): UB_SYNTH_TIMEOUT := 900

$(SYNTH_UNIT_TARGETS): synth-unit-%:
	$(call ub_synth,$(call SYNTH_UNIT_LIST,$*),$*,$(SYNTH_UNIT_DIR)/$*,$(SDC))
