# Routing and timing by corner after the final report
# The flow's own reports give the worst over all corners, so each corner is reported here.
set report_file $::env(REPORTS_DIR)/6_corner_report.rpt
puts "corner_report: $report_file"

# Worst slack of one corner, or NA without a constrained path
proc corner_worst {corner min_max} {
  set paths [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if { [llength $paths] == 0 } {
    return NA
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Sum the negative slack of every failing endpoint of one corner
proc corner_total {corner min_max} {
  set total 0.0
  set paths [find_timing_paths -path_delay $min_max -scenes $corner \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0]
  foreach path $paths {
    set total [expr { $total + [get_property $path slack] }]
  }
  return [format %.1f $total]
}

# Count signal nets with two or more pins, with and without wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}

set handle [open $report_file w]
puts $handle "nets routed $routed unrouted $unrouted"
puts "corner_report: nets routed $routed unrouted $unrouted"
puts $handle "# corner check worst_slack_ps total_negative_slack_ps"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set line "$corner $check [corner_worst $corner $min_max] [corner_total $corner $min_max]"
    puts $handle $line
    puts "corner_report: $line"
  }
}
close $handle
