[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop
cover: read_slang -DQUIET_DATA -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop
memory_map -rom-only
prep -top lk_txretry_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_txretry.v
../rtl/lk_txretry_step.v
../rtl/lk_txretry_ctl.v
../rtl/lk_txretry_slice.v
../rtl/lk_crc_s1.v
lk_ram_1p_free.sv
lk_txretry_prop.sv
