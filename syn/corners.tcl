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
