# Module timing from a by-module netlist

# Read the slow corner
foreach lib $::env(LGM_LIBS) {
  read_liberty $lib
}
# Leave recovery and removal to the layout
# Before placement rst_ni drives every clear and preset pin of the module on one unbuffered
# net, so those checks would measure the missing reset tree.
set sta_recovery_removal_checks_enabled 0
set summary [open $::env(LGM_SUMMARY) w]
file delete [file rootname $::env(LGM_SUMMARY)].rpt

foreach part $::env(LGM_PARTS) {
  # Link the module as the top, from a fresh read because linking frees the modules
  foreach netlist $::env(LGM_NETLIST) {
    read_verilog $netlist
  }
  link_design $part
  set ::env(DESIGN_NAME) $part
  read_sdc $::env(LGM_SDC)

  # Count standard cells, flops and macros, leaving out tie cells
  set cells 0
  set flops 0
  set macros 0
  foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
    set master [get_property $cell ref_name]
    if { [get_property $cell liberty_cell] in {"" NULL} } {
      error "time_parts: $part has no netlist or library cell for [get_full_name $cell] ($master)"
    } elseif { [string match fake* $master] } {
      incr macros
    } elseif { ![string match TIE* $master] } {
      incr cells
    }
  }
  set flops [llength [all_registers -cells -edge_triggered]]

  # Find the worst setup path to a data endpoint
  set endpoints [concat [all_registers -data_pins] [all_outputs]]
  set slack NA
  set from ""
  set to ""
  set paths [find_timing_paths -path_delay max -to $endpoints -group_path_count 1 \
    -sort_by_slack]
  if { [llength $paths] > 0 } {
    set path [lindex $paths 0]
    set slack [format %.0f [get_property $path slack]]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
  }
  report_checks -path_delay max -to $endpoints -group_path_count 1 -format full \
    -fields {fanout} -digits 1 >> [file rootname $::env(LGM_SUMMARY)].rpt
  puts "time_parts: $part cells $cells flops $flops macros $macros worst setup slack $slack ps"
  puts $summary "$part | cells $cells | flops $flops | macros $macros | wns_ps $slack | $from -> $to"
  flush $summary
}
close $summary
