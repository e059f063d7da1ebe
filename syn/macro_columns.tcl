# Register files in columns at the core's sides, pins toward the core
# The pins of a register file beside its M4 supply rails can only be entered by a wire that comes
# straight in from outside. Placed back to back, with pins facing across channels of 4 to 5 um, they
# left the router 1,151 violations, so we stack them here and leave the macro placer nothing to do.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]

# Macros in bank order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]

# Column height
set gap 1.08
set height 0
set width 0
foreach name $macros {
  set master [[$block findInst $name] getMaster]
  set height [expr {max($height, [ord::dbu_to_microns [$master getHeight]])}]
  set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
}
set per_column [expr {int(($core_top - $core_bottom + $gap) / ($height + $gap))}]
if {[llength $macros] > 2 * $per_column} {
  error "macro_columns.tcl: [llength $macros] macros of $height um do not fit in two columns of\
    [expr {$core_top - $core_bottom}] um"
}

# The right column's pins stand midway between two M5 tracks. Where a track crossed them, the router
# dropped vias onto the pins whose metal reached the supply rails beside them, and left 850 to 1,370
# violations in a column of four.
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]
set pin_width 0
foreach mterm [[[$block findInst [lindex $macros 0]] getMaster] getMTerms] {
  if {[$mterm getSigType] eq "SIGNAL"} {
    set pin_width [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getDX]
    break
  }
}
set right_limit [expr {round(($core_right - $width) * $dbu)}]
set right_x ""
foreach track $tracks {
  set x [expr {$track + ($pitch - $pin_width) / 2}]
  if {$x <= $right_limit} {
    set right_x [expr {double($x) / $dbu}]
  }
}
if {$right_x eq ""} {
  error "macro_columns.tcl: no M5 track left of the right column"
}

# Right column first, each column centred in height
set right_count [expr {min([llength $macros], $per_column)}]
set columns [list \
  [list [lrange $macros 0 [expr {$right_count - 1}]] $right_x R0] \
  [list [lrange $macros $right_count end] $core_left MY]]

foreach column $columns {
  lassign $column names x orientation
  set count [llength $names]
  if {$count == 0} {
    continue
  }
  set y [expr {($core_bottom + $core_top - $count * $height - ($count - 1) * $gap) / 2}]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set y [expr {$y + $height + $gap}]
  }
}
