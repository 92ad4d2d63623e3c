# The clock of four rules at the ports: the first tuner start after a tracker
# window in SEL, tuner starts against a trip and an amplitude stop, the table
# components of the frame that a feedforward clear or disable cuts, and the
# pulse trigger period at every frame phase
TOP_NAMES += sel-tuner-start tuner-trip-start ff-stop-phase pulse-period-phase
