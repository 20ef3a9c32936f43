# Loge-MMSE timing constraints
current_design lgm_top

set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Bound every port by separate maximum and minimum delays
set io_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.3] -clock clk $io_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk $io_inputs
set_output_delay -max [expr $clk_period * 0.3] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# Treat the asynchronous reset as a false path, because it is released through the synchronizer
set_false_path -from [get_ports rst_ni]
