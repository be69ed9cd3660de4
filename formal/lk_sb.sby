[tasks]
transmit tx
receive rx
reset
transmit_cover tx
receive_cover rx

[options]
transmit: mode prove
transmit: depth 8
receive: mode prove
receive: depth 4
reset: mode prove
reset: depth 8
transmit_cover: mode cover
transmit_cover: depth 16
receive_cover: mode cover
receive_cover: depth 8

[engines]
smtbmc yices

[script]
tx: read_slang -DCHECK_TX -I. lk_sb.v lk_sb_prop.sv --top lk_sb_prop
rx: read_slang -DCHECK_RX -I. lk_sb.v lk_sb_prop.sv --top lk_sb_prop
reset: read_slang -DCHECK_RESET -I. lk_sb.v lk_sb_prop.sv --top lk_sb_prop
memory_map -rom-only
prep -top lk_sb_prop

[files]
../rtl/lk_defs.vh
../rtl/lk_sb.v
lk_sb_prop.sv
