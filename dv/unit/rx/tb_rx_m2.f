+define+TB_MODULES=2
-f dv/unit/rx/tb_rx.f
