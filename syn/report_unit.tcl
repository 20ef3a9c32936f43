# Pre-placement unit timing
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

set unit $::env(DESIGN_NAME)
set report_file $::env(REPORTS_DIR)/lgm_unit_timing.rpt
set summary_file $::env(REPORTS_DIR)/lgm_unit_timing.txt
puts "report_unit: $unit"

# Leave recovery and removal to the layout
# Before placement rst_ni drives every clear and preset pin of the unit on one unbuffered
# net, so those checks would measure the missing reset tree.
set sta_recovery_removal_checks_enabled 0

# Collect data endpoints
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
if { [llength $macros] > 0 } {
  set macro_inputs [get_pins -of_objects $macros -filter "direction == input"]
  foreach pin $macro_inputs {
    if { ![string match *clk [get_full_name $pin]] } {
      lappend endpoints $pin
    }
  }
}

# Find the worst setup path at the slow corner
set paths [find_timing_paths -path_delay max -scenes WC -to $endpoints \
  -group_path_count 1 -sort_by_slack]
set slack NA
if { [llength $paths] > 0 } {
  set slack [format %.0f [get_property [lindex $paths 0] slack]]
}

# Count standard cells, flops and macros, leaving out tie cells
set cells 0
set flops 0
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macro_count
  } elseif { ![string match TIE* [$master getName]] } {
    incr cells
    if { [$master isSequential] } {
      incr flops
    }
  }
}
set area [format %.0f [sta::format_area [rsz::design_area] 0]]

# Write worst paths and endpoint list
report_checks -path_delay max -scenes WC -to $endpoints -group_path_count 3 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -format full -fields {fanout} \
  -digits 1 > $report_file
report_checks -path_delay max -scenes WC -to $endpoints -group_path_count 30 \
  -endpoint_path_count 1 -format end >> $report_file

set handle [open $summary_file w]
puts $handle "$unit [env_var_or_empty VERILOG_TOP_PARAMS] | cells $cells | flops $flops | macros $macro_count | area_um2 $area | wns_ps $slack"
close $handle
puts "report_unit: $unit cells $cells flops $flops macros $macro_count area $area um2 worst setup slack $slack ps"
