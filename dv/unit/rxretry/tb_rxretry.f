+incdir+rtl
rtl/lk_rxretry.v
rtl/lk_rxdemux.v
dv/checkers/lk_rxretry_chk.sv
dv/checkers/lk_rxdemux_chk.sv
dv/unit/rxretry/tb_rxretry.sv
