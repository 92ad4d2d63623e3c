# Pulsed operation: trigger to segment 0 and feedback latency in a pulse, the closed loop over
# whole pulses against the model and the setpoints against the integer model, the shortest
# period, table swaps during pulses, and mode changes, SEL, a dropout and a reset
TOP_NAMES += pulse-latency pulse-loop-iq pulse-loop-ap pulse-period pulse-swap pulse-mode

# The latency test of the same build gives the CW latencies that a pulse must keep, and the
# closed loop takes the model row at them.
top_args_pulse-latency_small = $(call top_measured,small)
top_args_pulse-latency_large = $(call top_measured,large)
top_args_pulse-loop-iq_small = $(call top_measured,small)
top_args_pulse-loop-iq_large = $(call top_measured,large)
top_args_pulse-loop-ap_small = $(call top_measured,small)
top_args_pulse-loop-ap_large = $(call top_measured,large)
test-top-pulse-latency-small test-top-pulse-loop-iq-small test-top-pulse-loop-ap-small: test-top-latency-small
test-top-pulse-latency-large test-top-pulse-loop-iq-large test-top-pulse-loop-ap-large: test-top-latency-large
