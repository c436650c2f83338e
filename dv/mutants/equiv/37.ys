# gdr_regs against its copy with the row applied, in both builds, as sequential miters for dprove
read_slang -D SYNTHESIS -I gold gold/gdr_pkg.sv gold/gdr_regs.sv gate/gdr_regs.sv --top gdr_regs_gold --top gdr_regs_gate -G INLINE=0
proc
async2sync
miter -equiv -flatten -make_assert gdr_regs_gold gdr_regs_gate miter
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
write_aiger -zinit miter_la.aig

design -reset
read_slang -D SYNTHESIS -I gold gold/gdr_pkg.sv gold/gdr_regs.sv gate/gdr_regs.sv --top gdr_regs_gold --top gdr_regs_gate -G INLINE=1
proc
async2sync
miter -equiv -flatten -make_assert gdr_regs_gold gdr_regs_gate miter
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
write_aiger -zinit miter_in.aig
