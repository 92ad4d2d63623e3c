# Tuner tests on the closed loops of the hold tests, with the motor model
# detuning each cavity
TOP_NAMES += tuner-move tuner-half-turn tuner-limits tuner-stop tuner-exact tuner-steps-wrap
# Held detector phases placed at the deadband and at the rounding of the average,
# against the tuner model's cases
TOP_NAMES += tuner-deadband tuner-deadband-enable tuner-rounding
