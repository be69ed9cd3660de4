[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. lk_txqueue.v lk_txqueue_ctl.v lk_txqueue_slice.v lk_txqueue_prop.sv --top lk_txqueue_prop
memory_map -rom-only
prep -top lk_txqueue_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_txqueue.v
../rtl/lk_txqueue_ctl.v
../rtl/lk_txqueue_slice.v
lk_txqueue_prop.sv
