# Slack by corner after detailed route, for the layout summary. Setup is read
# at WC and hold at BC, the worst path of each group in one report and every
# failing endpoint in another.
foreach {corner delay name} {WC max setup BC min hold} {
  report_checks -scenes $corner -path_delay $delay -format end \
    -group_path_count 1 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_${name}_${corner}_worst.rpt
  report_checks -scenes $corner -path_delay $delay -format end \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 \
    > $::env(REPORTS_DIR)/6_${name}_${corner}_failing.rpt
}
