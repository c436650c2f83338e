[tasks]
depth5
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth5: read_slang -DSYNTHESIS -I. gdr_ram_1r1w.sv gdr_ram_1p.sv gdr_ram_prop.sv --top gdr_ram_prop -G DEPTH=5
depth4: read_slang -DSYNTHESIS -I. gdr_ram_1r1w.sv gdr_ram_1p.sv gdr_ram_prop.sv --top gdr_ram_prop -G DEPTH=4
prep -top gdr_ram_prop

[files]
../../rtl/gdr_assert.svh
../../rtl/gdr_ram_1r1w.sv
../../rtl/gdr_ram_1p.sv
gdr_prove.svh
gdr_ram_prop.sv
