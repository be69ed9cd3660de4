+incdir+rtl
rtl/lk_sb.v
rtl/lk_regs.v
rtl/lk_capx.v
dv/checkers/lk_sb_chk.sv
dv/checkers/lk_regs_chk.sv
dv/checkers/lk_capx_chk.sv
dv/unit/ctl/tb_ctl.sv
