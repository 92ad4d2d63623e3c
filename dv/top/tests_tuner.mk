# Tuner tests on the closed loops of the hold tests, with the motor model
# detuning each cavity
TOP_NAMES += tuner-move tuner-half-turn tuner-limits tuner-stop tuner-exact
