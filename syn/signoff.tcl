# Sign-off of one routed unit, after the final report
# Writes signoff.txt beside the flow's reports, one check a line; make pnr fails on any FAIL.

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

set channel [open $::env(REPORTS_DIR)/signoff.txt w]
puts $channel [join $checks \n]
close $channel
puts [join $checks \n]
