# Die of erd_top_own, sized by its 8629 port bits rather than its cells
# Each port takes one track on M4 or M6 (left and right) or on M5 or M7 (top
# and bottom), and the edge stays under 70% full, so place_pins can always find
# a slot near the logic that uses the port. With two tracks on M4 and M5 only,
# the die was four times wider, its clock tree too slow for the inputs that
# feed flops directly, and its router too large in memory.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 90 90
export CORE_AREA = 1.08 1.08 88.92 88.92
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
