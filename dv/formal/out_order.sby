# gdr_out_order with the package cut to 2 queues, 4 ring slots and 4 output slots by formal.mk
[tasks]
small

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_ram_1r1w.sv gdr_out_order.sv gdr_out_order_prop.sv --top gdr_out_order_prop
prep -top gdr_out_order_prop

[files]
gdr_pkg.sv ../../build/formal/gdr_pkg_small.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_ram_1r1w.sv
../../rtl/gdr_out_order.sv
gdr_prove.svh
gdr_out_order_prop.sv
