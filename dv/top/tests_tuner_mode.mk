# Tuner windows across a change of the active mode, the follower role or pulsed
# operation landing inside a window, with new window fields in the same commit
# or landed a slot before
TOP_NAMES += tuner-mode-fields tuner-mode-pulsed tuner-mode-follower
