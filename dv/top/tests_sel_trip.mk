# Self-excited mode: trips, re-arm, trips on a mode commit, a reference dropout
# and the capture of the drive.
TOP_NAMES += sel-trip sel-trip-commit sel-dropout sel-capture
