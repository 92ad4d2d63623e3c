# Rules pinned to the clock: the tuner's amplitude stop against a pulse start,
# ratio loads completing in every slot phase, the first ramp step after a
# landing, the edge of ratio_refused, feedforward triggers on a follower and
# PLL_FREQ_LO slot by slot
TOP_NAMES += tuner-amp-start ratio-load-edge ramp-first-step ratio-refused-edge vs-ff-disabled pll-freq-read
