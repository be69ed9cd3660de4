+define+TB_MODULES=2
-f dv/unit/txarb/tb_lk_txarb.f
