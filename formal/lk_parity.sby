[tasks]
prove order
count
cover order

[options]
prove: mode prove
count: mode prove
count: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
count: smtbmc yices
cover: smtbmc yices

[script]
order: read_verilog -I. lk_parity.v
order: read_slang lk_parity_prop.sv --top lk_parity_prop
count: read_slang -DCHECK_COUNT -I. lk_parity.v lk_parity_prop.sv --top lk_parity_prop
memory_map -rom-only
prep -top lk_parity_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_parity.v
lk_parity_prop.sv
