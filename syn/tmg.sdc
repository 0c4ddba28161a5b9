# times in ps, as in the asap7 libraries
set clock_period 3125
set input_delay_max 625
set output_delay_max 625

# an output must hold its value 20 ps past the clock at the run's reference
# register, which a register's clock-to-output (32 ps at the fast corner)
# gives with the hold uncertainty to spare. an input is taken to change no
# earlier, so the runs on either side of a port check the same figure.
set input_delay_min 20
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# every run times its ports from the clock at one of its own ungated
# registers, at each corner, because the registers across each port take
# the clock as late as the run's own do. an input is then held only for the
# clock-to-output of its driver, not for the depth of the tree. the pins are
# the synthesized names. synthesis, which reads this before the registers
# are cells of the library, takes the ports on a virtual clock instead,
# which it counts from the edge at the registers as layout counts from the
# pin. the large build's top, which is synthesized but never laid out, keeps
# its ports on the clock port.
set blocks {tmg_lane tmg_ro}
set block_output_load_max 10
set block_output_slew_max 80
set reference_pins [dict create \
  tmg_lane {lane_timebase_q\[0\]$_DFF_PN0_/CLK} \
  tmg_ro {fault_late_q$_DFFE_PN0P_/CLK} \
  tmg_fetch {rr_q\[0\]$_DFFE_PN0P_/CLK} \
  tmg_sched {win_q\[0\]$_DFF_PN0_/CLK} \
  tmg_exec {timebase_q1\[3\]$_DFF_PN0_/CLK} \
  tmg_host {timebase_q\[3\]$_DFF_PN0_/CLK} \
  tmg_fb {timebase_ahead_q\[3\]$_DFF_P_/CLK} \
  tmg_xt {xt_nonzero_q\[0\]$_DFFE_PN0P_/CLK} \
  tmg_top {u_host.timebase_q\[3\]$_DFF_PN0_/CLK}]

# synthesis gives the design as an object, layout by its name. the name is
# asked for only where the table above lacks the design, because the query
# on a name is an error in layout, even when caught. every run that is laid
# out is in the table, and an object never is.
set design [current_design]
if {![dict exists $reference_pins $design]} {
  set design [get_name $design]
}

# a module that the equivalence check synthesizes alone has no reference
# register and is never laid out
set reference {}
if {[dict exists $reference_pins $design]} {
  set reference [get_pins -quiet [dict get $reference_pins $design]]
  if {[llength $reference] != 1} {
    error "$design: no register pin [dict get $reference_pins $design] to time the ports from"
  }
}
set mapped [expr {[llength $reference] > 0 &&
  [llength [get_lib_cells -quiet -of_objects [get_cells -of_objects $reference]]] > 0}]

# of the two builds' tops, only the small one holds the lanes as blocks.
# they are found by name, because synthesis warns on a filter by ref_name
# while its registers are not yet cells.
set ports_from_register [expr {[llength $reference] > 0}]
if {$design eq "tmg_top"} {
  set lanes [get_cells -quiet g_lane*u_lane]
  set ports_from_register [expr {[llength $lanes] > 0 &&
    [get_property [lindex $lanes 0] ref_name] eq "tmg_lane"}]
}

set port_clock clk
set port_timing {}
if {$ports_from_register} {
  if {$mapped} {
    set port_timing [list -reference_pin $reference]
  } else {
    create_clock -name clk_ports -period $clock_period
    set port_clock clk_ports
  }
}
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# data ports, rst_n among them
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $port_clock {*}$port_timing $data_inputs
set_input_delay -min $input_delay_min -clock $port_clock {*}$port_timing $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock {*}$port_timing [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock {*}$port_timing [all_outputs]

# block outputs. the block's timing model lumps the wire from the last cell
# to each output pin at that cell, and the top adds its own load behind the
# pin. the load limit keeps that cell next to the pin, and the slew limit
# keeps it strong enough for the top's wire.
if {$design in $blocks && $mapped} {
  set_max_capacitance $block_output_load_max [all_outputs]
  set_max_transition $block_output_slew_max [all_outputs]
}

# crossbar select paths. a lane's select registers drive the crossbar's
# select mux, whose word, flags and pre-cursor sample go back into a lane's
# history register, predistorter gate enable and multiplier with no register
# between. these paths cross two block boundaries, so their cycle, less the
# setup uncertainty, is shared out in ps and each run meets its own share:
#   lane 475: select register to lane_xt_select_o and lane_xt_source_o
#   top's wire 150: lane pin to the crossbar's cells
#   crossbar 625 (word and flags) or 375 (pre-cursor sample): decode and mux
#     to xt_pd_*_o from the select's arrival at 625. the crossbar's word
#     register has the select's share as well.
#   top's wire 150: crossbar cells to the lane pin
#   lane 1675 (word and flags) or 1925 (pre-cursor sample): xt_lane_*_i to
#     the history register or the gate enable, or through the AND and the
#     16 x 16 multiply to the product register
set register_output_delay 2600
set select_input_delay 625
set word_output_delay 1825
set word_input_delay 1400
set precursor_output_delay 2075
set precursor_input_delay 1150

# scheduler grant paths. the grant pops the head of the granted thread's
# fetch window, and a result-bit branch that completes in the scheduler
# swaps in the thread's taken-path buffer, both in the cycle of the grant.
# the paths run from registers of the fetch, exec, feedback and host units
# through the scheduler into the fetch unit's window registers with no
# register between, across two unit boundaries, and their cycle is shared
# out in the same way:
#   fetch, exec, feedback and host 475: register to the scheduler's inputs
#   wire 150
#   scheduler 1150: to sched_fetch_pop_o and sched_fetch_brr_o
#   wire 150
#   fetch 1150: sched_fetch_pop_i and sched_fetch_brr_i to the window
set grant_output_delay 1300
set grant_input_delay 1925

set split_budgets [dict create \
  tmg_lane [list \
    output $register_output_delay {lane_xt_select_o lane_xt_source_o} \
    input $word_input_delay {xt_lane_word_i xt_lane_nonzero_i xt_lane_source_nonzero_i} \
    input $precursor_input_delay {xt_lane_precursor_i}] \
  tmg_xt [list \
    input $select_input_delay {pd_xt_select_i pd_xt_source_i} \
    output $word_output_delay {xt_pd_word_o xt_pd_nonzero_o xt_pd_source_nonzero_o} \
    output $precursor_output_delay {xt_pd_precursor_o}] \
  tmg_fetch [list \
    output $register_output_delay {fetch_sched_head_o} \
    input $grant_input_delay {sched_fetch_pop_i sched_fetch_brr_i}] \
  tmg_exec [list \
    output $register_output_delay {exec_redirect_o exec_sched_halt_o exec_sched_illegal_o}] \
  tmg_fb [list \
    output $register_output_delay {fb_sched_event_count_o fb_sched_result_o fb_sched_drop_o fb_sched_bit_o}] \
  tmg_host [list \
    output $register_output_delay {host_seq_abort_o}] \
  tmg_sched [list \
    output $grant_output_delay {sched_fetch_pop_o sched_fetch_brr_o}]]
if {[dict exists $split_budgets $design]} {
  foreach {direction delay names} [dict get $split_budgets $design] {
    foreach name $names {
      set ports [get_ports -quiet $name*]
      if {[llength $ports] == 0} {
        error "$design: no port $name for its share of a split budget"
      }
      set_${direction}_delay -max $delay -clock $port_clock {*}$port_timing $ports
    }
  }
}

# reset. the tops' port rst_n feeds the reset synchronizer alone, which
# takes it asynchronously and releases it on the clock, so the two
# synchronizer registers are the only ends of a false path from the port.
# the rst_n of every other run is the synchronizer's output, which leaves a
# register and reaches asynchronous clears and gate enables, so it is timed
# as a data input, with recovery and removal at the clears.
set reset [get_ports -quiet rst_n]
set synchronizer_clock {u_rst_sync.sync_q$_DFF_PN0_/CLK}
if {$design eq "tmg_top"} {
  set synchronizer [get_cells -quiet {u_rst_sync.meta_q$_DFF_PN0_ u_rst_sync.sync_q$_DFF_PN0_}]
  if {[llength $synchronizer] != 2} {
    error "$design: no reset synchronizer registers u_rst_sync.meta_q and u_rst_sync.sync_q"
  }
  set_false_path -from $reset -to $synchronizer
}

# synthesis leaves the synchronized reset untimed, because its net has no
# buffers before the layout's repair and would be timed unbuffered. layout
# times it.
if {!$mapped && [llength $reset] > 0} {
  if {$design eq "tmg_top"} {
    set_false_path -from [get_pins $synchronizer_clock]
  } else {
    set_false_path -from $reset
  }
}

# the triggers are asynchronous and enter through two-flop synchronizers
set triggers [get_ports -quiet trig_i*]
if {[llength $triggers] > 0} {
  set_false_path -from $triggers
}
