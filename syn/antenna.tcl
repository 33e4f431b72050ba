# Antenna repair with margin

# Repair again with a 30% ratio margin, which the flow's own repair after
# global route does not take, so that fewer faults are left for the repair
# after detailed route, each of which costs a second detailed route.
repair_antennas -iterations 5 -ratio_margin 30
check_placement -verbose
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
