[tasks]
lanes8_stages1
lanes8_stages2
lanes8_stages4
lanes13_stages3

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
lanes8_stages1: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_circ_shifter.sv gdr_circ_shifter_prop.sv --top gdr_circ_shifter_prop -G LANES=8 -G STAGES=1
lanes8_stages2: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_circ_shifter.sv gdr_circ_shifter_prop.sv --top gdr_circ_shifter_prop -G LANES=8 -G STAGES=2
lanes8_stages4: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_circ_shifter.sv gdr_circ_shifter_prop.sv --top gdr_circ_shifter_prop -G LANES=8 -G STAGES=4
lanes13_stages3: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_circ_shifter.sv gdr_circ_shifter_prop.sv --top gdr_circ_shifter_prop -G LANES=13 -G STAGES=3
prep -top gdr_circ_shifter_prop

[files]
../../rtl/gdr_pkg.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_circ_shifter.sv
gdr_prove.svh
gdr_circ_shifter_prop.sv
