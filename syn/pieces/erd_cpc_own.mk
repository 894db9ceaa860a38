# Die of erd_cpc_own, tall enough for the fakeram7_2048x39 macro
# The macro is 166.6 um high, taller than the square die that 40% utilization
# gives (104 um), so we fix the height at 180 um and keep about 40% utilization.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 62 180
export CORE_AREA = 1.08 1.08 60.92 178.92
