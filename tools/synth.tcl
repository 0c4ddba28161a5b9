# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR [-GNAME=VALUE ..] [-blackbox=MODULE ..]
lassign $argv top file_list sdc out_dir
set parameters {}
set boxes {}
foreach word [lrange $argv 4 end] {
  if {[string match -G* $word]} {
    lappend parameters [string range $word 2 end]
  } elseif {[string match -blackbox=* $word]} {
    lappend boxes [string range $word 10 end]
  } else {
    puts stderr "synth.tcl: $word is neither -GNAME=VALUE nor -blackbox=MODULE"
    exit 1
  }
}

if {![info exists env(FLOW_HOME)]} {
  puts stderr "synth.tcl: FLOW_HOME must name the OpenROAD flow scripts"
  exit 1
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads 4
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
set_thread_count $threads

# sources of a file list, with nested -f lists
proc list_sources {file_list} {
  set handle [open $file_list]
  set words [regsub -all {//[^\n]*} [read $handle] ""]
  close $handle
  set sources {}
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word eq "-f"} {
      set words [lassign $words nested]
      lappend sources {*}[list_sources $nested]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $file_list: option $word is not taken here"
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# slow corner cells, then the memory macros
foreach group {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
               SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty [glob $lib_dir/asap7sc7p5t_$group.lib*]
}
read_liberty $lib_dir/fakeram_256x128.lib $lib_dir/fakeram7_128x64.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# registers keep their polarity so that the equivalence check can pair them
set_design_rules -same_polarity -no_loops

# modules kept whole, each proved against its RTL on its own (SYNTH_KEEP_<top>
# from tools.mk). a run of the proof itself keeps nothing.
set kept {}
if {[info exists env(SYNTH_KEEP_$top)] && ![info exists env(SYNTH_PROOF_RUN)]} {
  set kept $env(SYNTH_KEEP_$top)
}
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}

set rtl_options [list -top $top -define TMG_SYNTH_MACROS]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}

# blocks laid out on their own stay instances, here and in the reference
foreach box $boxes {
  lappend rtl_options -blackbox $box
}
read_rtl {*}$rtl_options [list_sources $file_list]
read_sdc $sdc

# the stages guide the equivalence check of the routed netlist. the proof
# of a kept module builds it alone with the operators of the unit's run
# (SYNTH_LIKE), so that its stages lead to the module as the unit holds it.
file mkdir $out_dir
file delete -force $out_dir/stages
set synth_options [list -stages $out_dir/stages]
if {[info exists env(SYNTH_LIKE)]} {
  lappend synth_options -like $env(SYNTH_LIKE)
}
synthesize {*}$synth_options
write_netlist $out_dir/$top.v
write_reference -findings $out_dir/reference.findings $out_dir/reference.v

# reports
report_results
report_design_area
report_cell_usage
report_memories
report_estimate -path_count 4
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 5

# with modules kept, the equivalence check builds each module once more on
# its own, from what this run was given
if {[llength $kept] > 0} {
  report_choices > $out_dir/choices.txt
  set handle [open $out_dir/kept.txt w]
  puts $handle "file_list [file normalize $file_list]"
  puts $handle "sdc [file normalize $sdc]"
  puts $handle "parameters $parameters"
  puts $handle "kept $kept"
  close $handle
}
