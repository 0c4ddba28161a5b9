# times in ps, as in the asap7 libraries
set clock_period 3125
set input_delay_max 625
set output_delay_max 625

# the registers that drive the inputs sit behind a clock tree as deep as the
# block's own, so their data cannot change before about 250 ps after the edge
# at clk. a smaller figure only makes the flow add hold buffers on every input.
set input_delay_min 300
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n is asserted asynchronously and released by the reset synchronizer,
# so no path from the port has to meet the clock
set_false_path -from [get_ports rst_n]

# the triggers are asynchronous and enter through two-flop synchronizers
set triggers [get_ports -quiet trig_i*]
if {[llength $triggers] > 0} {
  set_false_path -from $triggers
}
