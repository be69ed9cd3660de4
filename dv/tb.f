+incdir+rtl
+incdir+dv/env
-f rtl/lk_adapter.f
dv/models/fakeram7_64x256.v
dv/checkers/lk_adapter_chk.sv
dv/checkers/lk_capx_chk.sv
dv/checkers/lk_lsm_chk.sv
dv/checkers/lk_lsm_stack_chk.sv
dv/checkers/lk_parity_chk.sv
dv/checkers/lk_ram_1p_chk.sv
dv/checkers/lk_regs_chk.sv
dv/checkers/lk_rxdefmt_chk.sv
dv/checkers/lk_rxdemux_chk.sv
dv/checkers/lk_rxgearbox_chk.sv
dv/checkers/lk_rxretry_chk.sv
dv/checkers/lk_sb_chk.sv
dv/checkers/lk_txarb_chk.sv
dv/checkers/lk_txfmt_chk.sv
dv/checkers/lk_txgearbox_chk.sv
dv/checkers/lk_txretry_chk.sv
dv/checkers/tb_slot_hits.sv
dv/tb_pkg.sv
dv/tb_side_if.sv
dv/tb_slot.sv
dv/tb_top.sv
