# lgm_top timing from unit models

# Read the earliest output arrivals that unit_model.tcl writes beside each model
# Each line holds an output and its earliest arrival from the clock and from the inputs.
proc read_early { units libs } {
  set early [dict create]
  foreach unit $units {
    set file ""
    foreach lib $libs {
      if { [file rootname [file tail $lib]] eq $unit } {
        set file [file rootname $lib].early
      }
    }
    if { $file eq "" || ![file exists $file] } {
      error "link_top: no earliest output arrivals for $unit"
    }
    set handle [open $file]
    foreach line [split [read $handle] "\n"] {
      if { [llength $line] == 3 } {
        dict set early $unit [lindex $line 0] clock [lindex $line 1]
        dict set early $unit [lindex $line 0] inputs [lindex $line 2]
      }
    }
    close $handle
  }
  return $early
}

# Take the hold slack of a path with the earliest delay of every model arc on it
# A model arc carries the latest path between its pins, so each arc on a minimum path is
# replaced by the earliest arrival at its output from the clock or from the inputs.
proc hold_slack { path_end } {
  global early
  set slack [get_property $path_end slack]
  set previous ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
      set unit [get_property [get_cells -of_objects $pin] ref_name]
      if { [dict exists $early $unit] } {
        # Start a path launched by a model at its clock
        if { $previous eq "" } {
          set source clock
          set delay [expr { $arrival - [sta::time_sta_ui [$path_end source_clk_latency]] }]
        } else {
          set source inputs
          set delay [expr { $arrival - $previous }]
        }
        set earliest [dict get $early $unit [get_property $pin lib_pin_name] $source]
        if { $earliest eq "NA" } {
          error "link_top: no earliest arrival at [get_full_name $pin] from the $source"
        }
        set slack [expr { $slack - max(0.0, $delay - $earliest) }]
      }
    }
    set previous $arrival
  }
  return $slack
}

# Keep a path as its slack, start and end, because the next search frees it
# A minimum path takes its slack from hold_slack, and several paths of each endpoint are
# searched, because that slack can reorder them.
proc worst_paths { min_max args } {
  set paths {}
  if { $min_max eq "max" } {
    foreach path [find_timing_paths -path_delay max -group_path_count 100 \
      -endpoint_path_count 1 -sort_by_slack {*}$args] {
      lappend paths [list [format %.0f [get_property $path slack]] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
    return $paths
  }
  set worst [dict create]
  foreach path [find_timing_paths -path_delay min -group_path_count 1000 \
    -endpoint_path_count 10 {*}$args] {
    set slack [hold_slack $path]
    set end [get_full_name [get_property $path endpoint]]
    if { ![dict exists $worst $end] || $slack < [lindex [dict get $worst $end] 0] } {
      dict set worst $end [list $slack [get_full_name [get_property $path startpoint]] $end]
    }
  }
  foreach path [lsort -real -index 0 [dict values $worst]] {
    lappend paths [lreplace $path 0 0 [format %.0f [lindex $path 0]]]
  }
  return [lrange $paths 0 99]
}

proc write_paths { report title paths } {
  puts $report "$title\n"
  puts $report [format "%9s  %-60s %s" "Slack ps" Start End]
  foreach path $paths {
    puts $report [format "%9s  %-60s %s" {*}$path]
  }
  puts $report ""
}

proc pin_or_port { name } {
  set pins [get_pins -quiet $name]
  if { [llength $pins] == 0 } {
    set pins [get_ports $name]
  }
  return $pins
}

proc report_path { report_file title min_max start end } {
  set report [open $report_file a]
  puts $report "$title\n"
  if { $start eq "" } {
    puts $report "None\n"
  }
  close $report
  if { $start eq "" } {
    return
  }
  report_checks -path_delay $min_max -from [pin_or_port $start] -to [pin_or_port $end] \
    -format full -fields {input_pin fanout} -digits 1 >> $report_file
}

# Read the slow corner, the unit models and the glue
foreach lib $::env(LGM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LGM_NETLIST)
link_design lgm_top
set ::env(DESIGN_NAME) lgm_top
read_sdc $::env(LGM_SDC)
# Check the reset release at every clear pin of the glue and at the reset input of every
# unit, where the model holds the unit's reset budget as recovery and removal
set sta_recovery_removal_checks_enabled 1
# Releasing a clear or preset never changes a flop's output, so no path runs through one.
set sta_preset_clear_arcs_enabled 0
set units $::env(LGM_UNITS)
set early [read_early $units $::env(LGM_LIBS)]
set report_file $::env(LGM_REPORT)
set report [open $report_file w]

# Refuse a unit that did not link to its model
set models {}
foreach unit $units {
  set instances [get_cells -quiet -filter "ref_name == $unit" *]
  if { [llength $instances] != 1 || [get_property $instances liberty_cell] in {"" NULL} } {
    error "link_top: $unit is not linked to a timing model"
  }
  lappend models $instances
}

# Count the glue cells and flops, leaving out tie cells
set glue_cells 0
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set master [get_property $cell ref_name]
  if { $master ni $units && ![string match TIE* $master] } {
    incr glue_cells
  }
}
set glue_flops 0
foreach cell [all_registers -cells -edge_triggered] {
  if { [get_property $cell ref_name] ni $units } {
    incr glue_flops
  }
}

# Find the reset synchronizer from the reset inputs of lgm_csr, its ready copy included
set csr [get_full_name [get_cells -filter "ref_name == lgm_csr" *]]
set sync [get_fanin -to [get_pins [list $csr/rst_ni $csr/rst_ready_ni]] -startpoints_only \
  -only_cells]
if { [llength $sync] == 0 } {
  error "link_top: no reset synchronizer found"
}
set sync_names {}
foreach cell $sync {
  lappend sync_names [get_full_name $cell]
}
puts "link_top: reset synchronizer $sync_names"

# Check that the reset input of every unit carries its budget
foreach model $models {
  set reset_pin [get_pins -quiet [get_full_name $model]/rst_ni]
  if { [llength $reset_pin] == 1 && [llength [find_timing_paths -path_delay max \
    -to $reset_pin -path_group asynchronous]] == 0 } {
    error "link_top: no recovery check at [get_full_name $reset_pin]"
  }
}

# List the worst setup and hold paths, one per endpoint, the reset paths apart
foreach min_max {max min} {
  set data_paths($min_max) {}
  foreach path [worst_paths $min_max] {
    if { [regsub {/[^/]*$} [lindex $path 1] ""] ni $sync_names } {
      lappend data_paths($min_max) $path
    }
  }
  set unit_paths($min_max) [worst_paths $min_max -from $models -to $models]
  set reset_paths($min_max) [worst_paths $min_max -from $sync]
  lassign [lindex $data_paths($min_max) 0] data_slack($min_max) data_start($min_max) \
    data_end($min_max)
  lassign [lindex $unit_paths($min_max) 0] unit_slack($min_max) unit_start($min_max) \
    unit_end($min_max)
  lassign [lindex $reset_paths($min_max) 0] reset_slack($min_max) reset_start($min_max) \
    reset_end($min_max)
}
foreach {min_max check} {max setup min hold} {
  write_paths $report "Worst $check paths, one per endpoint, reset synchronizer left out" \
    [lrange $data_paths($min_max) 0 29]
  write_paths $report "Worst $check paths from unit to unit, one per endpoint" \
    [lrange $unit_paths($min_max) 0 29]
}
write_paths $report "Reset paths from the synchronizer, setup and recovery, one per endpoint" \
  $reset_paths(max)
write_paths $report "Reset paths from the synchronizer, hold and removal, one per endpoint" \
  $reset_paths(min)
close $report
# Report the worst paths in full
# A hold path in full shows the latest delay of each model arc.
foreach {min_max check note} {max setup "" min hold ", model arcs at their latest delay"} {
  report_path $report_file "Worst $check path, reset synchronizer left out$note" $min_max \
    $data_start($min_max) $data_end($min_max)
  report_path $report_file "Worst $check path from unit to unit$note" $min_max \
    $unit_start($min_max) $unit_end($min_max)
  puts "link_top: worst $check slack outside the units $data_slack($min_max) ps,\
    $data_start($min_max) -> $data_end($min_max)"
  puts "link_top: worst $check slack from unit to unit $unit_slack($min_max) ps,\
    $unit_start($min_max) -> $unit_end($min_max)"
}
report_path $report_file "Worst recovery path from the synchronizer" max $reset_start(max) \
  $reset_end(max)
report_path $report_file "Worst removal path from the synchronizer" min $reset_start(min) \
  $reset_end(min)
puts "link_top: worst reset slack, setup and recovery $reset_slack(max) ps,\
  hold and removal $reset_slack(min) ps"

# Time the released reset from the synchronizer to the ready outputs
# The descriptor TREADY is held low by CTRL.ENABLE, so it should have no such path.
foreach port {s_axis_chest_tready s_axis_data_tready pready pslverr s_axis_desc_tready} {
  set paths [find_timing_paths -path_delay max -from $sync -to [get_ports $port]]
  if { [llength $paths] == 0 } {
    puts "link_top: no reset path to $port"
    set report [open $report_file a]
    puts $report "\nReset path to $port\n\nNone\n"
    close $report
    continue
  }
  puts "link_top: reset path to $port, slack [format %.0f [get_property [lindex $paths 0] slack]] ps"
  set report [open $report_file a]
  puts $report "\nReset path to $port\n"
  close $report
  report_checks -path_delay max -from $sync -to [get_ports $port] -format full \
    -fields {input_pin fanout capacitance} -digits 1 >> $report_file
}

# Sum the cells, flops and macros of the unit runs, with their own worst slack
set summary [open $::env(LGM_SUMMARY) w]
set total_cells $glue_cells
set total_flops $glue_flops
set total_macros 0
set design_slack [expr { min($data_slack(max), $reset_slack(max)) }]
set design_hold [expr { min($data_slack(min), $reset_slack(min)) }]
foreach unit $units {
  set line ""
  set timing $::env(LGM_UNIT_RUNS)/reports/asap7/$unit/base/lgm_unit_timing.txt
  set parts $::env(LGM_UNIT_RUNS)/${unit}_parts.txt
  foreach file [list $timing $parts] {
    if { $line eq "" && [file exists $file] } {
      set handle [open $file]
      set line [lsearch -inline -regexp [split [read $handle] "\n"] "^$unit\[ |\]"]
      close $handle
    }
  }
  if { ![regexp {cells (\d+) \| flops (\d+) \| macros (\d+) .*wns_ps (-?\d+)} $line -> \
    cells flops macros slack] } {
    error "link_top: no unit run summary for $unit"
  }
  incr total_cells $cells
  incr total_flops $flops
  incr total_macros $macros
  set design_slack [expr { min($design_slack, $slack) }]
  puts $summary "$unit | cells $cells | flops $flops | macros $macros | wns_ps $slack"
}
puts $summary "glue of lgm_top | cells $glue_cells | flops $glue_flops | macros 0"
foreach {label name} {"outside the units" data "unit to unit" unit "reset synchronizer" reset} {
  set slacks ${name}_slack
  set starts ${name}_start
  set ends ${name}_end
  puts $summary "$label | wns_ps [set ${slacks}(max)] | [set ${starts}(max)] -> [set ${ends}(max)]"
  puts $summary "$label | whs_ps [set ${slacks}(min)] | [set ${starts}(min)] -> [set ${ends}(min)]"
}
puts $summary "lgm_top | cells $total_cells | flops $total_flops | macros $total_macros |\
  wns_ps $design_slack | whs_ps $design_hold"
close $summary
