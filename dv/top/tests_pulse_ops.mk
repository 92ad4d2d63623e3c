# Pulsed operation: trips and where requests meet, feedforward learned on pulses,
# feedforward that starts to play while the loop is held, leaving pulsed operation while
# feedforward plays, tuner windows over pulses, the pulse capture and its replacement by
# a trip, and a pulsed group
TOP_NAMES += pulse-trip pulse-ff pulse-ff-early pulse-ff-exit pulse-tuner pulse-capture pulse-vs
