# Pulsed operation: trips and where requests meet, feedforward learned on pulses,
# tuner windows over pulses, the pulse capture and its replacement by a trip, and
# a pulsed group
TOP_NAMES += pulse-trip pulse-ff pulse-tuner pulse-capture pulse-vs
