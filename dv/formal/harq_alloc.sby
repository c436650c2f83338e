[tasks]
pages4

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
pages4: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_harq_alloc.sv gdr_harq_alloc_prop.sv --top gdr_harq_alloc_prop -G PAGE_COUNT=4
prep -top gdr_harq_alloc_prop

[files]
../../rtl/gdr_pkg.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_harq_alloc.sv
gdr_prove.svh
gdr_harq_alloc_prop.sv
