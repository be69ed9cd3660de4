+incdir+rtl
rtl/lk_adapter.v
rtl/lk_txarb.v
rtl/lk_txarb_ctl.v
rtl/lk_txarb_place.v
rtl/lk_txarb_slice.v
rtl/lk_txqueue.v
rtl/lk_txqueue_ctl.v
rtl/lk_txqueue_slice.v
rtl/lk_txcredit.v
rtl/lk_txretry.v
rtl/lk_txretry_step.v
rtl/lk_txretry_ctl.v
rtl/lk_txretry_slice.v
rtl/lk_txfmt.v
rtl/lk_txasm.v
rtl/lk_txgearbox.v
rtl/lk_txgb_ctl.v
rtl/lk_txgb_slice.v
rtl/lk_crc_s1.v
rtl/lk_crc_s2.v
rtl/lk_crc_hdr.v
rtl/lk_rxdefmt.v
rtl/lk_rxalign.v
rtl/lk_rxcheck.v
rtl/lk_rxgearbox.v
rtl/lk_rxretry.v
rtl/lk_rxdemux.v
rtl/lk_sb.v
rtl/lk_parity.v
rtl/lk_capx.v
rtl/lk_lsm.v
rtl/lk_lsm_stack.v
rtl/lk_regs.v
rtl/lk_ram_1p.v
rtl/lk_sync.v
rtl/lk_linkin.v
