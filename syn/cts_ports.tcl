# Port delays from the built clock tree

# Find the clock tree span at the register clock pins
# The earliest arrival is at the fast corner and the latest at the slow corner.
set earliest ""
set latest ""
foreach pin [all_registers -clock_pins] {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if { $earliest == "" || $early < $earliest } {
    set earliest $early
  }
  if { $latest == "" || $late > $latest } {
    set latest $late
  }
}

# Refer the virtual clock to the middle of that span
# The flow repairs hold at both corners, so a value near either end would leave every
# port-fed flop or every output one side of it short by the whole span.
set insertion [expr {round(($earliest + $latest) / 2.0)}]
set_clock_latency $insertion [get_clocks clk_io]
set message [format "cts_ports: clk_io latency %d ps, register tree %.0f ps (BC) to %.0f ps (WC)" \
  $insertion $earliest $latest]
puts $message
set handle [open $::env(REPORTS_DIR)/4_clock_io.txt w]
puts $handle $message
close $handle

# Repair setup and hold against the new reference
if {[info exists ::env(LGM_HOLD_BUFFER_PERCENT)]} {
  repair_timing_helper -max_buffer_percent $::env(LGM_HOLD_BUFFER_PERCENT)
} else {
  repair_timing_helper
}
detailed_placement
check_placement -verbose
