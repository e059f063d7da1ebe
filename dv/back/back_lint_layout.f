+define+HV_LAYOUT
-f dv/back/back_lint.f
