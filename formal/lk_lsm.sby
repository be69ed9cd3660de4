[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -I. lk_lsm.v lk_lsm_stack.v
read_slang lk_lsm_prop.sv --top lk_lsm_prop
memory_map -rom-only
prep -top lk_lsm_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_lsm.v
../rtl/lk_lsm_stack.v
lk_lsm_prop.sv
