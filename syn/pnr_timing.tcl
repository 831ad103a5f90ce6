# =============================================================================
# pnr_timing.tcl : worst and violating paths per corner
# =============================================================================
# Read by pnr_sta.tcl and pnr_flat_sta.tcl once the design is timed

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "== Worst $corner $delay"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1 \
      -endpoint_path_count 1 -digits 1
    puts "== Violating $corner $delay"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max -0.05 -digits 1
  }
}
