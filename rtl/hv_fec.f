-f rtl/prim/hv_prim.f
