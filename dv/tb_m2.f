+define+TB_MODULES=2
-f dv/tb.f
