# the submodules and RAMs are the same on both sides, so they are boxes whose inputs are compared
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/3/gold build/equiv/3/gold/gdr_pkg.sv build/equiv/3/gold/gdr_sched_pkg.sv build/equiv/3/gold/gdr_ram_1r1w.sv build/equiv/3/gold/gdr_sched_dwrr_queue.sv build/equiv/3/gold/gdr_sched_dwrr_pick.sv build/equiv/3/gold/gdr_sched_dwrr.sv build/equiv/3/gold/gdr_sched_admit.sv build/equiv/3/gold/gdr_sched_fetch.sv build/equiv/3/gold/gdr_sched.sv --top gdr_sched
blackbox gdr_ram_1r1w* gdr_sched_dwrr* gdr_sched_admit* gdr_sched_fetch*
prep -top gdr_sched
setattr -set init 3'b000 w:state_q

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/3/gate build/equiv/3/gate/gdr_pkg.sv build/equiv/3/gate/gdr_sched_pkg.sv build/equiv/3/gate/gdr_ram_1r1w.sv build/equiv/3/gate/gdr_sched_dwrr_queue.sv build/equiv/3/gate/gdr_sched_dwrr_pick.sv build/equiv/3/gate/gdr_sched_dwrr.sv build/equiv/3/gate/gdr_sched_admit.sv build/equiv/3/gate/gdr_sched_fetch.sv build/equiv/3/gate/gdr_sched.sv --top gdr_sched
blackbox gdr_ram_1r1w* gdr_sched_dwrr* gdr_sched_admit* gdr_sched_fetch*
prep -top gdr_sched
setattr -set init 3'b000 w:state_q

# the proof starts from the reset state of state_q (SC_SETTLE) and leaves cur_retire_q free, so
# any value of the mutated register after reset is covered. Both stay inside one partition.
[match gdr_sched]
gold-nomatch cur_retire_q
gate-nomatch cur_retire_q
gold-nomatch state_q
gate-nomatch state_q

# plain partitions close in one step of sat, the rest go to pdr
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
