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

# the lane and readout lane blocks time their ports from the clock at one of
# their own ungated registers, at each corner, because the registers across
# each port take the clock as late as the block's own do. an input is then
# held only for the clock-to-output of its driver at the fast corner, not for
# the depth of the tree. the small build's top, whose tree is balanced
# against the blocks' latency, times its own ports in the same way. the pins
# are the synthesized names of lane_timebase_q, fault_late_q and the host's
# timebase_q. synthesis, which reads this before the registers are cells of
# the library, takes the ports on a virtual clock instead, which it counts
# from the edge at the registers as layout counts from the pin.
set blocks {tmg_lane tmg_ro}
set block_input_delay_min 30
set block_output_load_max 10
set block_output_slew_max 80
set reference_pins [dict create \
  tmg_lane {lane_timebase_q\[0\]$_DFF_PN0_/CLK} \
  tmg_ro {fault_late_q$_DFFE_PN0P_/CLK} \
  tmg_top {u_host.timebase_q\[3\]$_DFF_PN0_/CLK}]

# synthesis gives the design as an object, layout by its name
set design [current_design]
catch {set design [get_name $design]}

# of the two builds' tops, only the small one holds the blocks
set own_tree [expr {$design in $blocks}]
if {$design eq "tmg_top"} {
  set own_tree [expr {[llength [get_cells -quiet -filter "ref_name == tmg_lane" *]] > 0}]
}

set port_clock clk
set port_timing {}
if {$own_tree} {
  set reference [get_pins -quiet [dict get $reference_pins $design]]
  if {[llength $reference] != 1} {
    error "$design: no register pin [dict get $reference_pins $design] to time the ports from"
  }
  set input_delay_min $block_input_delay_min
  if {[llength [get_lib_cells -quiet -of_objects [get_cells -of_objects $reference]]] > 0} {
    set port_timing [list -reference_pin $reference]
  } else {
    create_clock -name clk_ports -period $clock_period
    set port_clock clk_ports
  }
}
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $port_clock {*}$port_timing $data_inputs
set_input_delay -min $input_delay_min -clock $port_clock {*}$port_timing $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock {*}$port_timing [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock {*}$port_timing [all_outputs]

# block outputs. the block's timing model lumps the wire from the last cell
# to each output pin at that cell, and the top adds its own load behind the
# pin. the load limit keeps that cell next to the pin, and the slew limit
# keeps it strong enough for the top's wire.
if {$design in $blocks && [llength $port_timing] > 0} {
  set_max_capacitance $block_output_load_max [all_outputs]
  set_max_transition $block_output_slew_max [all_outputs]
}

# pre-cursor sample budget. the path from the crossbar's word register or the
# lane's select register, through the select mux and the top's wire, into the
# lane's AND and 16 x 16 multiply is the only one across two block boundaries
# without a register. its cycle, less the uncertainty, is shared as
#   crossbar 1000 ps: the select's 625 ps input delay, 375 ps of decode and mux
#   top's wire 150 ps: crossbar cells to the lane pin
#   lane 1925 ps: pin to the product register, AND and multiply included
set precursor_output_delay 2075
set precursor_input_delay 1150
set precursor_outputs [get_ports -quiet xt_pd_precursor_o*]
if {[llength $precursor_outputs] > 0} {
  # the top's wire and the lane's share lie behind the crossbar's port
  set_output_delay -max $precursor_output_delay -clock $port_clock {*}$port_timing $precursor_outputs
}
set precursor_inputs [get_ports -quiet xt_lane_precursor_i*]
if {[llength $precursor_inputs] > 0} {
  # the crossbar's share and the top's wire lie ahead of the lane's port
  set_input_delay -max $precursor_input_delay -clock $port_clock {*}$port_timing $precursor_inputs
}

# rst_n is asserted asynchronously and released by the reset synchronizer,
# so no path from the port has to meet the clock
set_false_path -from [get_ports rst_n]

# the triggers are asynchronous and enter through two-flop synchronizers
set triggers [get_ports -quiet trig_i*]
if {[llength $triggers] > 0} {
  set_false_path -from $triggers
}
