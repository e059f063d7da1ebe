+define+HV_LAYOUT
-f rtl/hv_fec_bond.f
