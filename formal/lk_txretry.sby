[tasks]
prove
cover
prove_m2
cover_m2

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20
prove_m2: mode prove
prove_m2: depth 3
cover_m2: mode cover
cover_m2: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices
prove_m2: smtbmc yices
cover_m2: smtbmc yices

[script]
prove: read_slang -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop
cover: read_slang -DQUIET_DATA -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop
prove_m2: read_slang -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop -G MODULES=2
cover_m2: read_slang -DQUIET_DATA -I. lk_txretry.v lk_txretry_step.v lk_txretry_ctl.v lk_txretry_slice.v lk_crc_s1.v lk_ram_1p_free.sv lk_txretry_prop.sv --top lk_txretry_prop -G MODULES=2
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
