# FAULT MANAGER
# The unit takes the whole channel bank. With the self-excited mode's fields
# it has 952 port bits around a small core, more than every second track of
# the edge can hold, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
