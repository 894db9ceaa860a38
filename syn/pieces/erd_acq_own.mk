# Die of erd_acq_own, sized by its 2845 port bits rather than its cells
# Each port takes one track on M4 or M5, and the edge stays under 70% full, so
# place_pins can always find a slot near the logic that uses the port. With
# two tracks per port the die was four times larger, its clock tree too slow
# for the inputs that feed flops directly, and its router too large in memory.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 56 56
export CORE_AREA = 1.08 1.08 54.92 54.92
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
