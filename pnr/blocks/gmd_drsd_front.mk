# At the default utilization, global routing left a band near the top edge at up to 274 % of
# what detailed routing can fill.
export CORE_UTILIZATION = 30
