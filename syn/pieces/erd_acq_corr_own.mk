# Die of erd_acq_corr_own, sized by its 340 port bits rather than its cells
# We give each port two tracks on M4 or M5 and keep the edge under 70% full,
# so place_pins can always find a slot near the logic that uses the port.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 15 15
export CORE_AREA = 1.08 1.08 13.92 13.92
