# LAYOUT UNITS
# Both builds and the channel are too large to lay out whole, so every unit
# below is laid out on its own. The glue between them is not laid out. The
# large build's register file passes the cell limit of one layout, so its core
# and one channel bank are laid out instead.
LAYOUT_UNITS := ub_frontend ub_ddc ub_cordic_vec ub_ref_pll ub_ref_monitor \
  ub_rational_synth ub_rational_synth_large ub_ratio_nco ub_chan_ctrl ub_upconv ub_tuner ub_fault_mgr \
  ub_freq_track ub_regfile_bank_chan ub_regfile_core_large ub_capture ub_ff_table ub_pulse_seq ub_vsum

LAYOUT_DIR := $(BUILD)/pnr
LAYOUT_TARGETS := $(addprefix pnr-,$(LAYOUT_UNITS))
LAYOUT_LIST = $(if $(wildcard syn/units/$(1).f),syn/units/$(1).f,rtl/ub_llrf_small.f)
LAYOUT_RESULTS = $(LAYOUT_DIR)/$(1)/results/ihp-sg13g2/umbriel_$(1)/base

.PHONY: pnr pnr-report $(LAYOUT_TARGETS)

# Every unit runs even after one fails, and the table is printed either way.
pnr:
	@status=0; \
	for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	@$(PYTHON) syn/layout_report.py $(LAYOUT_DIR) $(LAYOUT_UNITS)

$(LAYOUT_TARGETS): pnr-%:
	$(call ub_layout_synth,$(call LAYOUT_LIST,$*),$*,$(LAYOUT_DIR)/$*/synth,$(SDC),$(if $(filter $*,$(SYNTH_SRAM_UNITS)),1,0))
	@rm -rf $(LAYOUT_DIR)/$*/results $(LAYOUT_DIR)/$*/logs $(LAYOUT_DIR)/$*/reports $(LAYOUT_DIR)/$*/objects
	$(call ub_layout_flow,$*,$(LAYOUT_DIR)/$*,$(LAYOUT_DIR)/$*/synth/$*.v,$(SDC),$(call LAYOUT_RESULTS,$*))
	@cp $(call LAYOUT_RESULTS,$*)/6_final.v $(LAYOUT_DIR)/$*/final.v
	@$(PYTHON) syn/layout_report.py $(LAYOUT_DIR) $*
