# Synthesis of one build: gatesyn tools/synth.tcl top T list F sdc S out DIR libs {..} lefs {..}
#   dont_use {..} keep {..} blackbox {..} params {NAME=VALUE ..} threads N

set options [dict merge {keep {} blackbox {} params {} threads 4} [dict create {*}$argv]]
foreach name {top list sdc out libs lefs dont_use keep blackbox params threads} {
  set $name [dict get $options $name]
}
file mkdir $out

# File list: -f, -y, +define+ and files
proc read_list {path} {
  set channel [open $path]
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} [read $channel] {}]]
  close $channel
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -f { read_list [lindex $words [incr index]] }
      -y { read_rtl -library_dir [lindex $words [incr index]] }
      +define+* {
        foreach define [lrange [split $word +] 2 end] { read_rtl -define $define }
      }
      +libext+* {}
      default { read_rtl $word }
    }
  }
}

set_thread_count $threads
read_liberty -dont_use $dont_use {*}$libs
read_lef {*}$lefs
read_rtl -top $top
foreach parameter $params {
  read_rtl -parameter $parameter
}
foreach module $blackbox {
  read_rtl -blackbox $module
}
read_list $list
set_design_rules -same_polarity
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
read_sdc $sdc

synthesize -stages $out/stages
write_netlist $out/$top.v
write_reference -findings $out/reference.findings $out/reference.v

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 50 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt
if {[llength $keep] > 0} {
  report_checks -path_count 100000000 -format end > $out/endpoints_all.txt
}
