[tasks]
full

[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
full: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_ram_1r1w.sv gdr_out_order.sv gdr_out_order_prop.sv --top gdr_out_order_prop
prep -top gdr_out_order_prop

[files]
../../rtl/gdr_pkg.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_ram_1r1w.sv
../../rtl/gdr_out_order.sv
gdr_prove.svh
gdr_out_order_prop.sv
