+define+TB_MODULES=2
-f dv/unit/rxretry/tb_rxretry.f
