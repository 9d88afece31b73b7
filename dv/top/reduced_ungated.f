+define+DL_NO_CLOCK_GATING
-f dv/top/reduced.f
