-f rtl/prim/hv_prim.f
-f dv/enc/enc_rtl.f
dv/enc/enc_lint_top.sv
