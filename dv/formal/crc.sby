[tasks]
crc24a_w8
crc24b_w8
crc16_w8

[options]
mode prove

[engines]
abc pdr

[script]
crc24a_w8: read_slang -DSYNTHESIS -I. gdr_crc.sv gdr_crc_prop.sv --top gdr_crc_prop -G CRC_W=24 -G POLY=24'h864CFB -G DATA_W=8
crc24b_w8: read_slang -DSYNTHESIS -I. gdr_crc.sv gdr_crc_prop.sv --top gdr_crc_prop -G CRC_W=24 -G POLY=24'h800063 -G DATA_W=8
crc16_w8: read_slang -DSYNTHESIS -I. gdr_crc.sv gdr_crc_prop.sv --top gdr_crc_prop -G CRC_W=16 -G POLY=16'h1021 -G DATA_W=8
prep -top gdr_crc_prop

[files]
../../rtl/gdr_assert.svh
../../rtl/gdr_crc.sv
gdr_prove.svh
gdr_crc_prop.sv
