+define+HV_LAYOUT
-f dv/bond_lane/bond_lane.f
