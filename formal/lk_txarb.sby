[tasks]
prove
cover
bmc_m2 m2 long
cover_m2 m2 long

[options]
prove: mode prove
cover: mode cover
cover: depth 16
bmc_m2: mode bmc
bmc_m2: depth 12
cover_m2: mode cover
cover_m2: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices
bmc_m2: smtbmc yices
cover_m2: smtbmc yices

[script]
~m2: read_slang -I. lk_txarb.v lk_txarb_ctl.v lk_txarb_place.v lk_txarb_slice.v lk_txqueue.v lk_txqueue_ctl.v lk_txqueue_slice.v lk_txcredit_free.sv lk_txarb_prop.sv --top lk_txarb_prop
m2: read_slang -I. lk_txarb.v lk_txarb_ctl.v lk_txarb_place.v lk_txarb_slice_free.sv lk_txqueue.v lk_txqueue_ctl.v lk_txqueue_slice.v lk_txcredit_free.sv lk_txarb_prop.sv --top lk_txarb_prop -G MODULES=2
memory_map -rom-only
prep -top lk_txarb_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_txarb.v
../rtl/lk_txarb_ctl.v
../rtl/lk_txarb_place.v
../rtl/lk_txarb_slice.v
../rtl/lk_txqueue.v
../rtl/lk_txqueue_ctl.v
../rtl/lk_txqueue_slice.v
lk_txcredit_free.sv
lk_txarb_slice_free.sv
lk_txarb_prop.sv
