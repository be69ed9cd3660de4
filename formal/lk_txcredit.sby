[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. lk_txcredit.v lk_txcredit_prop.sv --top lk_txcredit_prop
memory_map -rom-only
prep -top lk_txcredit_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_txcredit.v
lk_txcredit_prop.sv
