# lgm_top timing from unit models

# Keep a path as its slack, start and end, because the next search frees it
proc worst_paths { args } {
  set paths {}
  foreach path [find_timing_paths -path_delay max -group_path_count 100 -endpoint_path_count 1 \
    -sort_by_slack {*}$args] {
    lappend paths [list [format %.0f [get_property $path slack]] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
  return $paths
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

proc report_path { report_file title start end } {
  set report [open $report_file a]
  puts $report "$title\n"
  close $report
  report_checks -path_delay max -through [pin_or_port $start] -to [pin_or_port $end] \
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
set sta_recovery_removal_checks_enabled 0
# Releasing a clear or preset never changes a flop's output, so no path runs through one.
set sta_preset_clear_arcs_enabled 0
set units $::env(LGM_UNITS)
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

# List the worst setup paths, one per endpoint, the reset paths apart
set data_paths {}
foreach path [worst_paths] {
  if { [regsub {/[^/]*$} [lindex $path 1] ""] ni $sync_names } {
    lappend data_paths $path
  }
}
set unit_paths [worst_paths -from $models -to $models]
set reset_paths [worst_paths -from $sync]
lassign [lindex $data_paths 0] data_slack data_start data_end
lassign [lindex $unit_paths 0] unit_slack unit_start unit_end
lassign [lindex $reset_paths 0] reset_slack reset_start reset_end

write_paths $report "Worst setup paths, one per endpoint, reset synchronizer left out" \
  [lrange $data_paths 0 29]
write_paths $report "Worst setup paths from unit to unit, one per endpoint" \
  [lrange $unit_paths 0 29]
write_paths $report "Reset paths from the synchronizer, one per endpoint" $reset_paths
close $report
report_path $report_file "Worst setup path, reset synchronizer left out" $data_start $data_end
report_path $report_file "Worst setup path from unit to unit" $unit_start $unit_end
puts "link_top: worst setup slack outside the units $data_slack ps, $data_start -> $data_end"
puts "link_top: worst setup slack from unit to unit $unit_slack ps, $unit_start -> $unit_end"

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
set design_slack [expr { min($data_slack, $reset_slack) }]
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
puts $summary "outside the units | wns_ps $data_slack | $data_start -> $data_end"
puts $summary "unit to unit | wns_ps $unit_slack | $unit_start -> $unit_end"
puts $summary "reset synchronizer | wns_ps $reset_slack | $reset_start -> $reset_end"
puts $summary "lgm_top | cells $total_cells | flops $total_flops | macros $total_macros | wns_ps $design_slack"
close $summary
