# the RAM is the same on both sides, so it is a box whose inputs are compared
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/20/gold build/equiv/20/gold/gdr_pkg.sv build/equiv/20/gold/gdr_ram_1r1w.sv build/equiv/20/gold/gdr_harq_alloc.sv --top gdr_harq_alloc
blackbox gdr_ram_1r1w*
prep -top gdr_harq_alloc

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/20/gate build/equiv/20/gate/gdr_pkg.sv build/equiv/20/gate/gdr_ram_1r1w.sv build/equiv/20/gate/gdr_harq_alloc.sv --top gdr_harq_alloc
blackbox gdr_ram_1r1w*
prep -top gdr_harq_alloc

[strategy sat]
use sat
depth 5
