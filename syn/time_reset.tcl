# Reset timed from placement on
# Placement builds the reset tree, so the exception that the constraints set for synthesis and the
# floorplan is taken back before the floorplan writes its constraints.
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
}
