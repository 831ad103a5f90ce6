# =============================================================================
# sta.tcl : OpenSTA setup timing of the synthesized netlist
# =============================================================================
# Environment: STA_LIBS, STA_NETLIST, STA_TOP, STA_SDC, STA_PATHS

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Recovery and removal on the unbuffered reset tree wait for placement
set sta_recovery_removal_checks_enabled 0

puts "== Slack"
report_worst_slack -max -digits 0
report_wns -digits 0
report_tns -digits 0

puts "== Worst paths"
report_checks -path_delay max -format summary -group_path_count $::env(STA_PATHS) \
  -endpoint_path_count 1 -unique_paths_to_endpoint -digits 0

puts "== Violating endpoints"
report_checks -path_delay max -format end -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -1 -digits 0

puts "== Worst path"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 0

puts "== End"
