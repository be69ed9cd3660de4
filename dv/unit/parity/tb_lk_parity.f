+incdir+rtl
rtl/lk_sb.v
rtl/lk_parity.v
dv/checkers/lk_sb_chk.sv
dv/checkers/lk_parity_chk.sv
dv/unit/parity/tb_lk_parity.sv
