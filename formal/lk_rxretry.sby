[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. lk_rxretry.v lk_rxretry_prop.sv --top lk_rxretry_prop
memory_map -rom-only
prep -top lk_rxretry_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_rxretry.v
lk_rxretry_prop.sv
