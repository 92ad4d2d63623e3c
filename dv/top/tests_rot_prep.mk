# Move starts and word commits against a running move and against a ratio
# load's preparation, read slot by slot
TOP_NAMES += rot-prep
