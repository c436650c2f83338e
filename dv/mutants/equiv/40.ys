# gdr_sched_admit against its copy with the row applied, as a sequential miter for dprove
read_slang -D SYNTHESIS -I gold gold/gdr_pkg.sv gold/gdr_sched_pkg.sv gold/gdr_sched_admit.sv gate/gdr_sched_admit.sv --top gdr_sched_admit_gold --top gdr_sched_admit_gate
proc
async2sync
miter -equiv -flatten -make_assert gdr_sched_admit_gold gdr_sched_admit_gate miter
hierarchy -top miter
setundef -zero
opt -fast -nosdff -nodffe
dffunmap
zinit -all
techmap
opt -fast -nosdff -nodffe
dffunmap
aigmap
opt_clean
write_aiger -zinit miter.aig
