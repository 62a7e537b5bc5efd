# Setup and hold slack at both corners after detailed route, for the layout
# summary: the worst path of each group, and every failing endpoint.
foreach corner {WC BC} {
  foreach {delay check} {max setup min hold} {
    report_checks -scenes $corner -path_delay $delay -format end \
      -group_path_count 1 -endpoint_path_count 1 \
      > $::env(REPORTS_DIR)/6_${check}_${corner}_worst.rpt
    report_checks -scenes $corner -path_delay $delay -format end \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 \
      > $::env(REPORTS_DIR)/6_${check}_${corner}_failing.rpt
  }
}
