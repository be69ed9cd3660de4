+define+TB_MODULES=2
-f dv/unit/ram/unit.f
