# Loge-MMSE timing constraints
current_design $::env(DESIGN_NAME)

# Define the core clock at 533 MHz
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Time ports against a virtual clock that carries the clock tree insertion delay
# The neighbouring units hang off the same balanced tree as this one, so their launch and
# capture flops see the same delay. Without it, every flop fed from a port fails hold by the
# whole insertion delay once the tree is built. The core clock carries the same delay as an
# ideal latency until the tree replaces it.
set clk_insertion $::env(LGM_CLOCK_INSERTION)
create_clock -name clk_io -period $clk_period
set_clock_latency $clk_insertion [get_clocks {clk clk_io}]

# Bound every other port by separate maximum and minimum delays
# A sub-unit laid out alone is fed from registers of its unit, so its layout lowers the input
# share of the period (LGM_INPUT_PERCENT) from 30 % to what a clock-to-output and a wire take.
set input_percent 30
if { [info exists ::env(LGM_INPUT_PERCENT)] } {
  set input_percent $::env(LGM_INPUT_PERCENT)
}
set io_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $input_percent / 100.0}] -clock clk_io $io_inputs
# A part of a unit laid out alone takes some inputs straight from registers of its sibling
# parts (LGM_REGISTERED_INPUTS, port name patterns), which get the sub-unit share of 10 %.
if { [info exists ::env(LGM_REGISTERED_INPUTS)] && $::env(LGM_REGISTERED_INPUTS) ne "" } {
  set registered_inputs [get_ports -quiet $::env(LGM_REGISTERED_INPUTS)]
  if { [llength $registered_inputs] > 0 } {
    set_input_delay -max [expr {$clk_period * 0.1}] -clock clk_io $registered_inputs
  }
}
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk_io [all_outputs]
# Hold both sides of a unit boundary at the clock edge
# An output only has to hold until the edge, and an input may change right after it, so
# the hold of every path between units is checked at the flop it reaches.
set_input_delay -min 0 -clock clk_io $io_inputs
set_output_delay -min 0 -clock clk_io [all_outputs]

# Drive inputs and load outputs as a wire between units does
# The load is a 50 um route at 0.17 fF/um and one input pin.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $io_inputs
set_load 10 [all_outputs]

# Time the reset input of a unit as a synchronous input
# In lgm_top a unit's reset comes from the second stage of the reset synchronizer, so its
# release must meet recovery and removal at every clear pin like any other register input.
# It keeps the unit's 30 % input delay for the clock-to-output and the tree across lgm_top.
# Its release, like every input, may arrive at the clock edge itself, so removal is checked
# from a zero minimum delay.
# Only the reset port of lgm_top itself is cut, because its only loads are the synchronizer
# flops.
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  if { $::env(DESIGN_NAME) eq "lgm_top" } {
    set_false_path -from $reset_ports
  } else {
    set_input_delay -max [expr {$clk_period * 0.3}] -clock clk_io $reset_ports
  }
}
