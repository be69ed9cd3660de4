+define+TB_MODULES=2
-f dv/unit/txfmt/tb_lk_txfmt.f
