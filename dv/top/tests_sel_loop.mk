# Self-excited loop: latency of the phase path, start from zero field 40 half-bandwidths
# off, amplitude error, frequency estimate over +/-1 MHz and a detuning step
TOP_NAMES += sel-latency sel-start-up sel-start-down sel-error sel-freq sel-detune-step

# The large build compares its SEL latency with the small build's, and the other tests take
# the model rows at the latency their own build measured.
sel_latency_file = $(TOP_BUILD)/$(1)/sel_latency.txt
top_args_sel-latency_small = +sel_latency_out=$(call sel_latency_file,small)
top_args_sel-latency_large = +sel_latency_out=$(call sel_latency_file,large) \
  +expect_latency_sel=$$(word 1,$$(file < $(call sel_latency_file,small)))
sel_loop_measured = +latency_sel=$$(word 1,$$(file < $(call sel_latency_file,$(1))))
sel_loop_tests := sel-start-up sel-start-down sel-error sel-freq sel-detune-step
$(foreach name,$(sel_loop_tests),$(eval top_args_$(name)_small = $$(call sel_loop_measured,small)))
$(foreach name,$(sel_loop_tests),$(eval top_args_$(name)_large = $$(call sel_loop_measured,large)))
$(foreach name,$(sel_loop_tests),$(foreach build,small large,$(eval test-top-$(name)-$(build): test-top-sel-latency-$(build))))
test-top-sel-latency-large: test-top-sel-latency-small
