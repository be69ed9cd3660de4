+incdir+rtl
rtl/lk_rxretry.v
dv/checkers/lk_rxretry_chk.sv
dv/unit/rxretry/tb_rxretry.sv
