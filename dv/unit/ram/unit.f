+incdir+rtl
rtl/lk_ram_1p.v
dv/models/fakeram7_64x256.v
dv/checkers/lk_ram_1p_chk.sv
dv/unit/ram/tb_ram.sv
