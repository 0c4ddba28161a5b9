# setup and hold of the routed design at each corner, on the parasitics that
# the final report extracted
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner $::env(CORNERS) {
  puts "corner $corner setup"
  report_check_types -scenes $corner -max_delay -format slack_only
  puts "corner $corner hold"
  report_check_types -scenes $corner -min_delay -format slack_only
}

# the pre-cursor sample against its budget: from the lane's port, to the
# crossbar's port, or to the lanes' pins in the small build's top
set precursor_from [get_ports -quiet xt_lane_precursor_i*]
set precursor_to [concat [get_ports -quiet xt_pd_precursor_o*] \
  [get_pins -quiet -hierarchical */xt_lane_precursor_i*]]
if {[llength $precursor_from] > 0 || [llength $precursor_to] > 0} {
  set ends [expr {[llength $precursor_from] > 0 ? [list -from $precursor_from] : [list -to $precursor_to]}]
  foreach corner $::env(CORNERS) {
    puts "corner $corner precursor"
    report_checks -path_delay max -scenes $corner {*}$ends -format end
    report_checks -path_delay max -scenes $corner {*}$ends -fields {capacitance slew fanout}
  }
}
