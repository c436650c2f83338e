# an aligned address decodes every offset of the queue area, and an unaligned one never reaches it,
# so the default arm is dead. state_q starts from ST_IDLE and area_q, offset_q and error_q stay in
# one partition, so the proof sees that ST_EXEC is entered only through ST_DECODE.
[gold]
read_slang -D SYNTHESIS -I build/equiv/37/gold build/equiv/37/gold/gdr_pkg.sv build/equiv/37/gold/gdr_regs.sv --top gdr_regs
prep -top gdr_regs
setattr -set init 3'b000 w:state_q

[gate]
read_slang -D SYNTHESIS -I build/equiv/37/gate build/equiv/37/gate/gdr_pkg.sv build/equiv/37/gate/gdr_regs.sv --top gdr_regs
prep -top gdr_regs
setattr -set init 3'b000 w:state_q

[match gdr_regs]
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch area_q
gate-nomatch area_q
gold-nomatch offset_q
gate-nomatch offset_q
gold-nomatch error_q
gate-nomatch error_q

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
