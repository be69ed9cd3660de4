+incdir+rtl
rtl/lk_crc_s1.v
rtl/lk_crc_s2.v
rtl/lk_crc_hdr.v
rtl/lk_rxgearbox.v
rtl/lk_rxdefmt.v
rtl/lk_rxalign.v
rtl/lk_rxcheck.v
rtl/lk_rxdemux.v
dv/checkers/lk_rxgearbox_chk.sv
dv/checkers/lk_rxdefmt_chk.sv
dv/checkers/lk_rxdemux_chk.sv
dv/unit/rx/tb_rx.sv
