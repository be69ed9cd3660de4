+incdir+rtl
rtl/lk_crc_s1.v
rtl/lk_crc_s2.v
rtl/lk_crc_hdr.v
rtl/lk_txfmt.v
rtl/lk_txasm.v
rtl/lk_txgearbox.v
rtl/lk_txgb_ctl.v
rtl/lk_txgb_slice.v
dv/checkers/lk_txfmt_chk.sv
dv/checkers/lk_txgearbox_chk.sv
dv/unit/txfmt/tb_lk_txfmt.sv
