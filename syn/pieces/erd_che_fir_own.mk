# Die of the erd_che_fir piece, spread for the router
# At 40% utilization the tap multipliers left over 6,000 violations after the
# first detailed-routing pass and the router grew past 10 GB, so we give the
# piece a third more area and a lower placement density.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
