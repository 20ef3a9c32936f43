# Loge-MMSE timing constraints
current_design $::env(DESIGN_NAME)

# Define the core clock at 533 MHz
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Bound every other port by separate maximum and minimum delays
set io_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $io_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $io_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]

# Release of the asynchronous reset is timed from the synchronizer, never from the port
set_false_path -from [get_ports rst_ni]
