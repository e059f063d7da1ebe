# Helvellyn-FEC and its units, times in ps

set clk_period 3125

# Port budgets
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min 0

# Clock, virtual where a unit has no clock port
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The reset net has no buffers until placement builds its tree, so synthesis and the floorplan
# time data pins only. The layout lifts this exception once the design is placed
# (syn/time_reset.tcl).
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
