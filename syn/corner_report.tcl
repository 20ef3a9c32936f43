# Routing and timing by corner after the final report
# The flow's own reports give the worst over all corners, so each corner is reported here.
set report_file $::env(REPORTS_DIR)/6_corner_report.rpt
puts "corner_report: $report_file"

# Name the check of a path end
# Recovery and removal at the clear and preset pins are kept apart from setup and hold.
proc check_name { path min_max } {
  if { [$path check_role] in {recovery removal} } {
    return [$path check_role]
  }
  return [expr { $min_max eq "max" ? "setup" : "hold" }]
}

# Find the worst slack and total negative slack of each check of one corner
# The worst path of every path group is searched, so that each check has its own worst, and
# every failing endpoint is summed once for its check.
proc corner_checks { corner min_max } {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 \
    -sort_by_slack] {
    set check [check_name $path $min_max]
    set slack [get_property $path slack]
    if { ![dict exists $worst $check] || $slack < [dict get $worst $check] } {
      dict set worst $check $slack
    }
  }
  set total [dict create]
  foreach path [find_timing_paths -path_delay $min_max -scenes $corner \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0] {
    set check [check_name $path $min_max]
    if { ![dict exists $total $check] } {
      dict set total $check 0.0
    }
    dict set total $check [expr { [dict get $total $check] + [get_property $path slack] }]
  }
  set checks [expr { $min_max eq "max" ? {setup recovery} : {hold removal} }]
  set lines {}
  foreach check $checks {
    set worst_slack NA
    if { [dict exists $worst $check] } {
      set worst_slack [format %.1f [dict get $worst $check]]
    }
    set total_slack 0.0
    if { [dict exists $total $check] } {
      set total_slack [format %.1f [dict get $total $check]]
    }
    lappend lines "$corner $check $worst_slack $total_slack"
  }
  return $lines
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
  foreach min_max {max min} {
    foreach line [corner_checks $corner $min_max] {
      puts $handle $line
      puts "corner_report: $line"
    }
  }
}
close $handle
