[tasks]
pages4

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
pages4: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_pool_pkg.sv gdr_ram_1r1w.sv gdr_fifo.sv gdr_pool_alloc.sv gdr_pool_alloc_prop.sv --top gdr_pool_alloc_prop -G PAGE_COUNT=4 -G PREFETCH=2
prep -top gdr_pool_alloc_prop

[files]
../../rtl/gdr_pkg.sv
../../rtl/gdr_pool_pkg.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_ram_1r1w.sv
../../rtl/gdr_fifo.sv
../../rtl/gdr_pool_alloc.sv
gdr_prove.svh
gdr_pool_alloc_prop.sv
