# With the 128-beat buffer the detailed route left 575 violations among the seven register files
# at the default utilization.
export CORE_UTILIZATION = 30
