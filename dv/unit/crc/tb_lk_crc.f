+incdir+rtl
rtl/lk_crc_s1.v
rtl/lk_crc_s2.v
rtl/lk_crc_hdr.v
dv/unit/crc/tb_lk_crc.sv
