# Full-design timing by unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

set report_file $::env(REPORTS_DIR)/lgm_top_timing.rpt
set summary_file $::env(REPORTS_DIR)/lgm_top_timing.txt
set units {u_csr u_seq u_ingest u_gram u_inv4 u_wgen u_wbuf u_track u_eq u_demap}
puts "report_top: [env_var_or_empty VERILOG_TOP_PARAMS]"

# Count standard cells, flops and macros by unit, leaving out tie cells
foreach unit [concat $units top] {
  set cells($unit) 0
  set flops($unit) 0
  set macros($unit) 0
}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set unit [lindex [split [$inst getName] "/."] 0]
  if { [lsearch -exact $units $unit] < 0 } {
    set unit top
  }
  if { [$master getType] == "BLOCK" } {
    incr macros($unit)
  } elseif { ![string match TIE* [$master getName]] } {
    incr cells($unit)
    if { [$master isSequential] } {
      incr flops($unit)
    }
  }
}

# Sort data endpoints by unit: flop data pins, macro inputs and output ports
# Reset pins are left out because the reset nets are not buffered before placement.
foreach unit [concat $units top] {
  set endpoints($unit) {}
}
set pins [all_registers -data_pins]
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if { ![string match *clk [get_full_name $pin]] } {
      lappend pins $pin
    }
  }
}
foreach pin $pins {
  set unit [lindex [split [get_full_name $pin] "/."] 0]
  if { [lsearch -exact $units $unit] < 0 } {
    set unit top
  }
  lappend endpoints($unit) $pin
}
set endpoints(top) [concat $endpoints(top) [all_outputs]]

# Find the worst setup path at the slow corner into each unit
set handle [open $summary_file w]
set report [open $report_file w]
close $report
set worst NA
foreach unit [concat $units top] {
  set slack NA
  if { [llength $endpoints($unit)] > 0 } {
    set paths [find_timing_paths -path_delay max -scenes WC -to $endpoints($unit) \
      -group_path_count 1 -sort_by_slack]
    if { [llength $paths] > 0 } {
      set slack [format %.0f [get_property [lindex $paths 0] slack]]
      if { $worst == "NA" || $slack < $worst } {
        set worst $slack
      }
    }
    report_checks -path_delay max -scenes WC -to $endpoints($unit) -group_path_count 1 \
      -format full -fields {fanout} -digits 1 >> $report_file
  }
  set line "$unit | cells $cells($unit) | flops $flops($unit) | macros $macros($unit) | wns_ps $slack"
  puts $handle $line
  puts "report_top: $line"
}

# Total the design
set area [format %.0f [sta::format_area [rsz::design_area] 0]]
set total_cells 0
set total_flops 0
set total_macros 0
foreach unit [concat $units top] {
  incr total_cells $cells($unit)
  incr total_flops $flops($unit)
  incr total_macros $macros($unit)
}
set line "lgm_top | cells $total_cells | flops $total_flops | macros $total_macros | area_um2 $area | wns_ps $worst"
puts $handle $line
puts "report_top: $line"
close $handle

# Fail when a unit has no cells, because its instance names were not matched
set missing {}
foreach unit $units {
  if { $cells($unit) == 0 } {
    lappend missing $unit
  }
}
if { [llength $missing] > 0 && $::env(DESIGN_NAME) == "lgm_top" } {
  puts "report_top: no cells found for $missing"
  exit 1
}
