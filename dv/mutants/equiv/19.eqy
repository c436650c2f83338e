# the chain unit is compared alone; its RAM is the same on both sides, so it is a box whose inputs
# are compared
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/19/gold build/equiv/19/gold/gdr_pkg.sv build/equiv/19/gold/gdr_ram_1r1w.sv build/equiv/19/gold/gdr_harq_chain.sv --top gdr_harq_chain
blackbox gdr_ram_1r1w*
hierarchy -top gdr_harq_chain
prep -top gdr_harq_chain
setattr -set init 3'b000 w:state_q

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/19/gate build/equiv/19/gate/gdr_pkg.sv build/equiv/19/gate/gdr_ram_1r1w.sv build/equiv/19/gate/gdr_harq_chain.sv --top gdr_harq_chain
blackbox gdr_ram_1r1w*
hierarchy -top gdr_harq_chain
prep -top gdr_harq_chain
setattr -set init 3'b000 w:state_q

# the proof starts from the reset state of state_q (CH_IDLE) with collect_q and slot_q free. These
# registers and their next values stay inside the partitions that read them, so the first cycle
# of a walk is seen together with slot_q.
[match gdr_harq_chain]
gold-nomatch collect_q
gate-nomatch collect_q
gold-nomatch slot_q
gate-nomatch slot_q
gold-nomatch state_q
gate-nomatch state_q

# plain partitions close in one step of sat, the rest go to pdr
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
