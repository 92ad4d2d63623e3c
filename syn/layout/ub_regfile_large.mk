# REGISTER FILE, LARGE BUILD
# The unit drives the banks of six channels and has 10,688 port bits, more
# than every second track of Metal2 and Metal3 on its edge can hold. Pins
# take every track on two layers in each direction.
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
