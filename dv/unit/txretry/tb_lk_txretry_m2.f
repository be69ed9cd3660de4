+define+TB_MODULES=2
-f dv/unit/txretry/tb_lk_txretry.f
