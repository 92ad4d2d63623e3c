# COMMIT writes completing in every slot phase for the control, synthesizer
# and channel banks, a second COMMIT and a shadow write against the copy
# clock, and move starts committed in the last clock of a slot
TOP_NAMES += commit-edge-control commit-edge-synth commit-edge-channel commit-edge-again commit-edge-race \
  commit-edge-move
