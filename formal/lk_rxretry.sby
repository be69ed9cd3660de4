[tasks]
prove
cover
prove_m2 m2
cover_m2 m2

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
prove_m2: mode prove
prove_m2: depth 4
cover_m2: mode cover
cover_m2: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
prove_m2: smtbmc yices
cover_m2: smtbmc yices

[script]
~m2: read_slang -I. lk_rxretry.v lk_rxretry_prop.sv --top lk_rxretry_prop
m2: read_slang -I. lk_rxretry.v lk_rxretry_prop.sv --top lk_rxretry_prop -G MODULES=2
memory_map -rom-only
prep -top lk_rxretry_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_rxretry.v
lk_rxretry_prop.sv
