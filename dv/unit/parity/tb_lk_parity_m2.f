+define+TB_MODULES=2
-f dv/unit/parity/tb_lk_parity.f
