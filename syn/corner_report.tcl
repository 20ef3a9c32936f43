# Routing and timing by corner after the final report
# The flow's own reports give the worst over all corners, so each corner is reported here.
set report_file $::env(REPORTS_DIR)/6_corner_report.rpt
puts "corner_report: $report_file"

# Name the checks that a path end counts for
# Setup and hold take every check of their kind, so that the two cover the whole sign-off.
# Recovery and removal at the clear and preset pins are also counted alone.
proc path_checks { path all } {
  if { [$path check_role] in {recovery removal} } {
    return [list $all [$path check_role]]
  }
  return [list $all]
}

# Find the worst slack and total negative slack of each check of one corner
# The worst path of every path group is searched, so that each check has its own worst, and
# every failing endpoint is summed once for each check it counts for.
proc corner_checks { corner min_max } {
  set all [expr { $min_max eq "max" ? "setup" : "hold" }]
  set checks [list $all [expr { $min_max eq "max" ? "recovery" : "removal" }]]
  foreach check $checks {
    set worst($check) NA
    set total($check) 0.0
  }
  foreach path [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 \
    -sort_by_slack] {
    set slack [get_property $path slack]
    foreach check [path_checks $path $all] {
      if { $worst($check) eq "NA" || $slack < $worst($check) } {
        set worst($check) $slack
      }
    }
  }
  foreach path [find_timing_paths -path_delay $min_max -scenes $corner \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0] {
    foreach check [path_checks $path $all] {
      set total($check) [expr { $total($check) + [get_property $path slack] }]
    }
  }
  set lines {}
  foreach check $checks {
    if { $worst($check) ne "NA" } {
      set worst($check) [format %.1f $worst($check)]
    }
    lappend lines "$corner $check $worst($check) [format %.1f $total($check)]"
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
