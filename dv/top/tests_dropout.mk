# Reference dropout and track-and-hold tests. The fifty dropouts run as five
# groups of ten, each on its own seed, so they can run side by side.
DROPOUT_GROUPS := 1 2 3 4 5
TOP_NAMES += dropout-half dropout-spark
TOP_NAMES_SMALL += $(addprefix dropouts-,$(DROPOUT_GROUPS)) dropout-ratio dropout-ramp dropout-trip \
  dropout-commit dropout-edge dropout-reset dropout-rotator
$(foreach group,$(DROPOUT_GROUPS),$(eval top_args_dropouts-$(group)_small = +dropout_seed=$(group)))
