+incdir+rtl
rtl/lk_lsm_stack.v
rtl/lk_lsm.v
dv/checkers/lk_lsm_chk.sv
dv/checkers/lk_lsm_stack_chk.sv
dv/unit/lsm/tb_lk_lsm.sv
