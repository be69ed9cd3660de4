+incdir+rtl
rtl/lk_txqueue.v
rtl/lk_txcredit.v
rtl/lk_txarb.v
dv/checkers/lk_txarb_chk.sv
dv/unit/txarb/tb_lk_txarb.sv
