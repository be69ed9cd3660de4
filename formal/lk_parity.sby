[tasks]
prove order
count
timeout
receive rx
cover order
receive_cover rx

[options]
prove: mode prove
count: mode prove
count: depth 4
timeout: mode prove
timeout: depth 2
receive: mode prove
receive: depth 1
cover: mode cover
cover: depth 16
receive_cover: mode cover
receive_cover: depth 7

[engines]
prove: abc pdr
count: smtbmc yices
timeout: smtbmc yices
receive: smtbmc bitwuzla
cover: smtbmc yices
receive_cover: smtbmc yices

[script]
order: read_slang -DCHECK_ORDER -I. lk_parity.v lk_parity_prop.sv --top lk_parity_prop
count: read_slang -DCHECK_COUNT -I. lk_parity.v lk_parity_prop.sv --top lk_parity_prop
timeout: read_slang -DCHECK_TIMEOUT -I. lk_parity.v lk_parity_prop.sv --top lk_parity_prop
rx: read_slang -DCHECK_RECEIVE -I. lk_parity.v lk_parity_prop.sv --top lk_parity_prop
memory_map -rom-only
prep -top lk_parity_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_parity.v
lk_parity_prop.sv
