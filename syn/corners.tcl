# setup, hold, recovery and removal of the routed design at each corner, on
# the parasitics that the final report extracted
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner $::env(CORNERS) {
  foreach {check option} {setup -max_delay hold -min_delay recovery -recovery removal -removal} {
    puts "corner $corner $check"
    report_check_types -scenes $corner $option -format slack_only
  }
}

# paths through the crossbar's select mux against their budgets, in the
# crossbar, in the lane, or through the lanes' pins of the small build's top.
# each section holds one or more reports of the worst path.
set word_inputs {xt_lane_word_i* xt_lane_nonzero_i* xt_lane_source_nonzero_i*}
set flag_inputs {xt_lane_nonzero_i* xt_lane_source_nonzero_i*}
set sections {}
if {[llength [get_ports -quiet xt_pd_precursor_o*]] > 0} {
  lappend sections precursor [list [list -to [get_ports xt_pd_precursor_o*]]]
  lappend sections select [list \
    [list -to [get_ports {xt_pd_word_o* xt_pd_nonzero_o* xt_pd_source_nonzero_o*}]]]
} elseif {[llength [get_ports -quiet xt_lane_precursor_i*]] > 0} {
  # the gate enable of the predistorter
  set gate [get_pins -quiet {u_pd/u_gate_pd.u_icg/ENA}]
  if {[llength $gate] != 1} {
    error "no enable pin of the predistorter's clock gate u_pd/u_gate_pd.u_icg"
  }
  lappend sections precursor [list [list -from [get_ports xt_lane_precursor_i*]]]
  lappend sections select [list [list -from [get_ports $word_inputs]] \
    [list -to [get_ports {lane_xt_select_o* lane_xt_source_o*}]]]
  lappend sections gate [list [list -from [get_ports $flag_inputs] -to $gate]]
} elseif {[llength [get_pins -quiet -hierarchical */xt_lane_precursor_i*]] > 0} {
  set word_pins [concat {*}[lmap name $word_inputs {get_pins -hierarchical */$name}]]
  lappend sections precursor [list [list -to [get_pins -hierarchical */xt_lane_precursor_i*]]]
  lappend sections select [list [list -to $word_pins]]
}

# the scheduler's grant paths against their budget, from the units that
# drive the scheduler, through the scheduler, or into the fetch unit
set grant [list \
  -to {fetch_sched_head_o* exec_redirect_o* exec_sched_halt_o* exec_sched_illegal_o*
    fb_sched_event_count_o* fb_sched_result_o* fb_sched_drop_o* fb_sched_bit_o*
    host_seq_abort_o*} \
  -to {sched_fetch_pop_o* sched_fetch_brr_o*} \
  -from {sched_fetch_pop_i* sched_fetch_brr_i*}]
set reports {}
foreach {direction names} $grant {
  set ports [get_ports -quiet $names]
  if {[llength $ports] > 0} {
    lappend reports [list $direction $ports]
  }
}
if {[llength $reports] > 0} {
  lappend sections grant $reports
}

foreach corner $::env(CORNERS) {
  foreach {section reports} $sections {
    puts "corner $corner $section"
    foreach ends $reports {
      report_checks -path_delay max -scenes $corner {*}$ends -format end
    }
    foreach ends $reports {
      report_checks -path_delay max -scenes $corner {*}$ends -fields {capacitance slew fanout}
    }
  }
}
