+define+HV_LAYOUT
-f syn/hv_bond_alone.f
