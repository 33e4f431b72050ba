# Antenna repair with margin
#
# Runs after global route. Diodes placed here with a 30% ratio margin leave
# detailed route with no antenna fault to repair, so the router does not run a
# second time with its pin access.

repair_antennas -iterations 5 -ratio_margin 30
check_placement -verbose
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
