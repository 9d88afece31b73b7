+define+DL_REDUCED
-f dv/top/tb.f
