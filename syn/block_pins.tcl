# slew, load and fanout at every pin of the blocks placed in a routed top, at
# each corner, on the parasitics that the final report extracted
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set blocks [concat [get_cells -quiet -filter "ref_name == tmg_lane" *] \
  [get_cells -quiet -filter "ref_name == tmg_ro" *]]
if {[llength $blocks] == 0} {
  error "no lane or readout lane block in [current_design]"
}

# one section for each pin and corner, with the checks of the pin's net
foreach block $blocks {
  foreach pin [get_pins -of_objects $block] {
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} {
      puts "block pin [get_property $pin full_name] unconnected"
      continue
    }
    set loads [concat [get_pins -quiet -of_objects $net -filter "direction == input"] \
      [get_ports -quiet -of_objects $net -filter "direction == output"]]
    puts "block pin [get_property $pin full_name] fanout [llength $loads]"
    foreach corner $::env(CORNERS) {
      puts "block pin [get_property $pin full_name] [get_property $pin direction] corner $corner"
      report_check_types -scenes $corner -net $net -max_slew -max_capacitance -max_fanout \
        -max_count 1000 -digits 1
    }
  }
}
puts "block pins done"
