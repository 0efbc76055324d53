# Antenna repair after global routing with a 30% ratio margin, because the flow's own repair without a margin left
# violations for the detailed router. The guides are written again for the repaired nets.
repair_antennas -ratio_margin 30 -iterations 5
check_placement -verbose
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
write_guides $::env(RESULTS_DIR)/route.guide
