[tasks]
prove one
cover one
prove_m2 m2
cover_m2 m2
halves_m2 halves
halves_cover_m2 halves

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
prove_m2: mode prove
prove_m2: depth 4
cover_m2: mode cover
cover_m2: depth 16
halves_m2: mode prove
halves_m2: depth 4
halves_cover_m2: mode cover
halves_cover_m2: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices
prove_m2: smtbmc yices
cover_m2: smtbmc yices
halves_m2: smtbmc yices
halves_cover_m2: smtbmc yices

[script]
one: read_slang -I. lk_rxretry.v lk_rxretry_prop.sv --top lk_rxretry_prop
m2: read_slang -I. lk_rxretry.v lk_rxretry_prop.sv --top lk_rxretry_prop -G MODULES=2
halves: read_slang -I. lk_rxretry.v lk_rxretry_halves_prop.sv --top lk_rxretry_halves_prop
memory_map -rom-only
~halves: prep -top lk_rxretry_prop
halves: prep -top lk_rxretry_halves_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_rxretry.v
lk_rxretry_prop.sv
lk_rxretry_halves_prop.sv
