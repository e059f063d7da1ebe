# Hold repair behind the clock tree, with room for the lanes' input paths
# Every data input of bond_lane_top fans out to registers and register-file pins whose clock arrives
# 125 to 275 ps after the port, so some 2,000 endpoints need up to 180 ps of buffers at WC, more
# than 5,000 buffers in all. The flow's own repair stops at a fifth of the cells, which is too few,
# so we carry on from where it stopped with a cap of half.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
