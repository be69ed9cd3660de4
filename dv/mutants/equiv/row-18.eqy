# Row 18: start value of the CRC-32 row picker, both parameter values

[gold]
plugin -i slang
read_slang -I gold/rtl --top crc_s1_pair gold/rtl/lk_crc_s1.v equiv/crc_s1_pair.v
prep -flatten -top crc_s1_pair
opt -full -purge
opt_clean -purge
rename -hide w:*

[gate]
plugin -i slang
read_slang -I gate/rtl --top crc_s1_pair gate/rtl/lk_crc_s1.v equiv/crc_s1_pair.v
prep -flatten -top crc_s1_pair
opt -full -purge
opt_clean -purge
rename -hide w:*

[strategy sat]
use sat
depth 1
