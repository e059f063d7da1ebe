# Sign-off of one routed unit, after the final report
# Writes signoff.txt beside the flow's reports, one check a line and then the unit's size; make pnr
# fails on any FAIL.

set checks {}

proc record {name value pass} {
  upvar checks checks
  lappend checks [format "%-22s %14s  %s" $name $value [expr {$pass ? "pass" : "FAIL"}]]
}

# Routing
set routed [design_is_routed]
record "every net routed" [expr {$routed ? "yes" : "no"}] $routed

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  record "router DRC violations" $violations [expr {$violations == 0}]
} else {
  record "router DRC violations" "no report" 0
}

# Setup and hold per corner, in ps
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup -max hold -min} {
    set slack [sta::worst_slack $delay -corner $corner]
    record "$corner $side slack" [format %.1f $slack] [expr {$slack >= 0}]
  }
}

# Size, for the results table
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set die [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
lappend checks [format "%-22s %14d" "standard cells" $cells]
lappend checks [format "%-22s %14d" "macros" $macros]
lappend checks [format "%-22s %14.1f" "cell area (um2)" $cell_area]
lappend checks [format "%-22s %14.1f" "die area (um2)" \
  [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]]
lappend checks [format "%-22s %13.0f%%" "utilization" [expr {100.0 * $cell_area / $core_area}]]

set channel [open $::env(REPORTS_DIR)/signoff.txt w]
puts $channel [join $checks \n]
close $channel
puts [join $checks \n]
