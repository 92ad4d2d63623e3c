# REFERENCE MONITOR
# The unit has 778 port bits around a core of about 100 um, more than every
# second track of the edge can hold, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
