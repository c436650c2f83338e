# with no correction pending every pend_valid_q bit is already clear, so taking it clears nothing;
# with one pending the loop overwrites every take bit. The registers match by name.
[gold]
read_slang -D SYNTHESIS -I build/equiv/40/gold build/equiv/40/gold/gdr_pkg.sv build/equiv/40/gold/gdr_sched_pkg.sv build/equiv/40/gold/gdr_sched_admit.sv --top gdr_sched_admit
prep -top gdr_sched_admit

[gate]
read_slang -D SYNTHESIS -I build/equiv/40/gate build/equiv/40/gate/gdr_pkg.sv build/equiv/40/gate/gdr_sched_pkg.sv build/equiv/40/gate/gdr_sched_admit.sv --top gdr_sched_admit
prep -top gdr_sched_admit

# the take bits differ when nothing is pending, so they stay inside the partitions of the
# pending flags they clear
[match gdr_sched_admit]
gold-nomatch correct_take
gate-nomatch correct_take

[strategy sat]
use sat
depth 1
