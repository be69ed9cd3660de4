+define+TB_MODULES=2
-f dv/unit/ctl/tb_ctl.f
