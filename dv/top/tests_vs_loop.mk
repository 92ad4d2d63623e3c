# Vector-sum loop tests: latency in and out of groups, the regulated sum of three cavities
# on one amplifier, the detector on a follower's own stream, the sum's shift and
# saturation, and feedforward learning on a leader
TOP_NAMES += vs-latency vs-loop vs-detector vs-shift vs-ff

# The large build compares its latencies with the small build's, and the closed loop
# takes the model row at the I/Q latency that its own build measured.
vs_latency_file = $(TOP_BUILD)/$(1)/vs_latency.txt
vs_latency_word = $$(word $(2),$$(file < $(call vs_latency_file,$(1))))
top_args_vs-latency_small = +vs_latency_out=$(call vs_latency_file,small)
top_args_vs-latency_large = +vs_latency_out=$(call vs_latency_file,large) \
  +expect_latency_iq=$(call vs_latency_word,small,1) +expect_latency_ap=$(call vs_latency_word,small,2) \
  +expect_latency_sel=$(call vs_latency_word,small,3)
top_args_vs-loop_small = +latency_iq=$(call vs_latency_word,small,1)
top_args_vs-loop_large = +latency_iq=$(call vs_latency_word,large,1)

test-top-vs-latency-large: test-top-vs-latency-small
test-top-vs-loop-small: test-top-vs-latency-small
test-top-vs-loop-large: test-top-vs-latency-large
