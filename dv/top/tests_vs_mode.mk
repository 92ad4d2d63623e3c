# Vector-sum groups in the loop modes: SEL entry and handover on a group
# leader, followers on ratios of their own, a reference dropout on a group and
# the tuners of the members
TOP_NAMES += vs-sel vs-ratio vs-dropout vs-tuner
