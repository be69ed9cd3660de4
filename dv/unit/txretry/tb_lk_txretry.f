+incdir+rtl
dv/models/fakeram7_64x256.v
rtl/lk_ram_1p.v
rtl/lk_crc_s1.v
rtl/lk_txretry.v
rtl/lk_txretry_step.v
rtl/lk_txretry_ctl.v
rtl/lk_txretry_slice.v
dv/checkers/lk_ram_1p_chk.sv
dv/checkers/lk_txretry_chk.sv
dv/unit/txretry/tb_lk_txretry.sv
