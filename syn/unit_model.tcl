# Unit timing model

# Read the slow corner and the unit's own netlist
foreach lib $::env(LGM_LIBS) {
  read_liberty $lib
}
set unit $::env(LGM_UNIT)
set model_file $::env(LGM_MODEL)
read_verilog $::env(LGM_NETLIST)
link_design $unit
set ::env(DESIGN_NAME) $unit

# Read the constraints without the driving cell of the inputs
# In lgm_top each model pin is driven by its real driver, which the link times, so a driving
# cell kept here would count the input drive twice.
rename set_driving_cell lgm_set_driving_cell
proc set_driving_cell { args } {}
read_sdc $::env(LGM_SDC)
rename set_driving_cell ""
rename lgm_set_driving_cell set_driving_cell

# Refer the model to its clock pin
# lgm_top gives that pin the same ideal latency, which the model would otherwise count twice.
unset_clock_latency [get_clocks {clk clk_io}]
set period [get_property [get_clocks clk] period]

# Take the reset budget of the unit from its input delays
# With no latency and no driving cell, the arrival at rst_ni is its input delay.
proc port_arrival { port min_max } {
  set path [lindex [find_timing_paths -path_delay $min_max -from $port -group_path_count 1] 0]
  return [get_property [lindex [get_property $path points] 0] arrival]
}
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  set reset_late [port_arrival $reset_ports max]
  set reset_early [port_arrival $reset_ports min]
}

# Leave the clear pins out of the extracted model
# Before placement rst_ni drives every clear pin of the unit on one unbuffered net, so a
# margin taken through it holds either one driver into thousands of pins or no tree at all.
# The model carries the unit's reset budget at rst_ni instead, and the unit layout checks
# recovery and removal behind it. A gate that rst_ni reaches besides the clear pins is
# extracted as any other input.
set sta_recovery_removal_checks_enabled 0
# Releasing a clear or preset never changes a flop's output, so no path runs through one.
set sta_preset_clear_arcs_enabled 0

puts "unit_model: $unit, [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]] cells"
write_timing_model -library_name ${unit}_model -cell_name $unit $model_file

# Give rst_ni the budget as recovery and removal and the load of one buffer
# The layout buffers the reset net behind the port, so the pin no longer presents the clear
# pins of the whole unit.
if { [llength $reset_ports] > 0 } {
  set recovery [format %.2f [expr { $period - $reset_late }]]
  set removal [format %.2f $reset_early]
  set buffer_load [get_property [lindex [get_lib_pins */BUFx2_ASAP7_75t_R/A] 0] capacitance]
  set handle [open $model_file]
  set lines [split [read $handle] "\n"]
  close $handle
  set start [lsearch -exact $lines "    pin(\"rst_ni\") \{"]
  set load [lsearch -start $start -regexp $lines {^      capacitance : }]
  if { $start < 0 || $load != $start + 2 } {
    error "unit_model: no rst_ni pin group in $model_file"
  }
  set checks {}
  foreach {type value} [list recovery_rising $recovery removal_rising $removal] {
    lappend checks "      timing() \{" "        related_pin : \"clk\";" \
      "        timing_type : $type;" "        rise_constraint(scalar) \{" \
      "          values(\"$value\");" "        \}" "      \}"
  }
  set lines [lreplace $lines $load $load "      capacitance : $buffer_load;" {*}$checks]
  set handle [open $model_file w]
  puts -nonewline $handle [join $lines "\n"]
  close $handle
  puts "unit_model: rst_ni recovery $recovery ps, removal $removal ps, load $buffer_load fF"
}
puts "unit_model: $unit written to $model_file"

# Write the earliest arrival at each output, from the clock and from the inputs
# A model arc holds the latest path of its pair of pins, which the link would also take for
# hold. The link therefore takes the earliest arrival at the output from the same kind of
# source in its place. From the inputs it is the earliest over all of them, which bounds the
# arc of any one. The outputs carry no load, as in the model, whose tables add it.
set_input_delay 0 -clock clk_io [all_inputs -no_clocks]
set_load 0 [all_outputs]
set early [dict create]
foreach {source clock} {clock clk inputs clk_io} {
  foreach path [find_timing_paths -from [get_clocks $clock] -path_delay min -to [all_outputs] \
    -group_path_count 1000000 -endpoint_path_count 1] {
    dict set early [get_full_name [get_property $path endpoint]] $source \
      [format %.1f [sta::time_sta_ui [$path data_arrival_time]]]
  }
}
set early_file [file rootname $model_file].early
set handle [open $early_file w]
foreach port [get_ports -quiet [all_outputs]] {
  set name [get_full_name $port]
  set line $name
  foreach source {clock inputs} {
    if { [dict exists $early $name $source] } {
      append line " [dict get $early $name $source]"
    } else {
      append line " NA"
    }
  }
  puts $handle $line
}
close $handle
puts "unit_model: earliest output arrivals written to $early_file"
