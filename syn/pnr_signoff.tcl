# Sign-off checks of the routed design

set report $::env(REPORTS_DIR)/6_signoff.rpt
set limit 1000000

proc section { report title } {
  set handle [open $report a]
  puts $handle "\n=== $title"
  close $handle
}

set handle [open $report w]
puts $handle "design $::env(DESIGN_NAME) corners $::env(CORNERS)"
close $handle

# List every failing endpoint and the worst path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section $report "$corner $check endpoints"
    report_checks -path_delay $delay -corner $corner -format end -slack_max 0 \
      -group_path_count $limit -endpoint_path_count 1 >> $report
    section $report "$corner $check worst path"
    report_checks -path_delay $delay -corner $corner -format full -group_path_count 1 \
      -digits 1 >> $report
  }
}

# Check that every data port has a minimum and a maximum delay
section $report "port delays"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $report
section $report "port delays end"

# Check that the reset port is timed
section $report "reset paths"
report_checks -from [get_ports rst_n] -path_delay min_max -format end >> $report

# Count wiring faults of the routed nets
section $report "wiring"
set faults [check_wiring]
set handle [open $report a]
puts $handle "wiring faults $faults"
close $handle
