# Tuner pulses and direction changes at the ports, clock by clock, after a
# window's decision and around the copy clock of a mode change, a disable or a
# new TUNER_PULSE
TOP_NAMES += tuner-pulse-start tuner-pulse-copy tuner-pulse-width
