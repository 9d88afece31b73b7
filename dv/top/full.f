-f dv/top/tb.f
