# Die of erd_acq_own, sized by its 2845 port bits rather than its cells
# We give each port two tracks on M4 or M5 and keep the edge under 70% full,
# so place_pins can always find a slot near the logic that uses the port.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 110 110
export CORE_AREA = 1.08 1.08 108.92 108.92
