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

# the lane and readout lane blocks time their ports from the clock at one of
# their own ungated registers, at each corner, because the registers across
# each port take the clock as late as the block's own do. an input is then
# held only for the clock-to-output of its driver at the fast corner, not for
# the depth of the tree. the pins are the synthesized names of lane_timebase_q
# and fault_late_q.
set block_input_delay_min 30
set block_reference_pins [dict create \
  tmg_lane {lane_timebase_q\[0\]$_DFF_PN0_/CLK} \
  tmg_ro {fault_late_q$_DFFE_PN0P_/CLK}]
set design [current_design]
set port_timing {}
if {[dict exists $block_reference_pins $design]} {
  set reference [get_pins -quiet [dict get $block_reference_pins $design]]
  if {[llength $reference] != 1} {
    error "$design: no register pin [dict get $block_reference_pins $design] to time the ports from"
  }
  set input_delay_min $block_input_delay_min
  set port_timing [list -reference_pin $reference]
}

# data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk {*}$port_timing $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$port_timing $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$port_timing [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$port_timing [all_outputs]

# rst_n is asserted asynchronously and released by the reset synchronizer,
# so no path from the port has to meet the clock
set_false_path -from [get_ports rst_n]

# the triggers are asynchronous and enter through two-flop synchronizers
set triggers [get_ports -quiet trig_i*]
if {[llength $triggers] > 0} {
  set_false_path -from $triggers
}
