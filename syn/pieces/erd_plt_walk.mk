# Die of erd_plt_walk, sized by its 1117 port bits rather than its cells
# We give each port two tracks on M4 or M5 and keep the edge under 70% full,
# so place_pins can always find a slot near the logic that uses the port.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 45 45
export CORE_AREA = 1.08 1.08 43.92 43.92
