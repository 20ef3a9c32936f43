# Unit timing model

# Read the slow corner and the unit's own netlist
foreach lib $::env(LGM_LIBS) {
  read_liberty $lib
}
set unit $::env(LGM_UNIT)
read_verilog $::env(LGM_NETLIST)
link_design $unit
set ::env(DESIGN_NAME) $unit
read_sdc $::env(LGM_SDC)
set sta_recovery_removal_checks_enabled 0
# Releasing a clear or preset never changes a flop's output, so no path runs through one.
set sta_preset_clear_arcs_enabled 0

# Keep the paths from the unit's reset input, which the SDC cuts
# The reset input should reach only clear pins. Any gate it reaches besides them is then
# timed in lgm_top from the reset synchronizer.
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  unset_path_exceptions -from $reset_ports
}

# Refer the model to its clock pin
# lgm_top gives that pin the same ideal latency, which the model would otherwise count twice.
unset_clock_latency [get_clocks {clk clk_io}]

puts "unit_model: $unit, [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]] cells"
write_timing_model -library_name ${unit}_model -cell_name $unit $::env(LGM_MODEL)
puts "unit_model: $unit written to $::env(LGM_MODEL)"
