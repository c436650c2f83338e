[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -DSYNTHESIS -I. gdr_fifo.sv gdr_fifo_prop.sv --top gdr_fifo_prop -G DEPTH=1
depth3: read_slang -DSYNTHESIS -I. gdr_fifo.sv gdr_fifo_prop.sv --top gdr_fifo_prop -G DEPTH=3
depth4: read_slang -DSYNTHESIS -I. gdr_fifo.sv gdr_fifo_prop.sv --top gdr_fifo_prop -G DEPTH=4
prep -top gdr_fifo_prop

[files]
../../rtl/gdr_assert.svh
../../rtl/gdr_fifo.sv
gdr_prove.svh
gdr_fifo_prop.sv
