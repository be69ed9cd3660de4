+incdir+rtl
rtl/lk_txqueue.v
rtl/lk_txqueue_ctl.v
rtl/lk_txqueue_slice.v
rtl/lk_txcredit.v
rtl/lk_txarb.v
rtl/lk_txarb_ctl.v
rtl/lk_txarb_place.v
rtl/lk_txarb_slice.v
dv/checkers/lk_txarb_chk.sv
dv/unit/txarb/tb_lk_txarb.sv
