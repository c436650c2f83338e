# the parser as one module (gold) against its front and back parts (gate), as sequential
# miters for dprove, run in build/eqy/job_parser by syn/eqy/job_parser.sh
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/gdr_pkg.sv ../../../rtl/gdr_bg_pkg.sv gold.sv ../../../rtl/gdr_job_parser_front.sv ../../../rtl/gdr_job_parser_back.sv gate.sv --top gdr_job_parser_gold --top gdr_job_parser_gate -G LANES=384 -G INLINE=0
proc
async2sync
miter -equiv -flatten -make_assert gdr_job_parser_gold gdr_job_parser_gate miter
hierarchy -top miter
memory_map
setundef -zero
opt -fast -nosdff -nodffe
dffunmap
zinit -all
techmap
opt -fast -nosdff -nodffe
dffunmap
aigmap
opt_clean
write_aiger -zinit miter_384_0.aig

design -reset
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/gdr_pkg.sv ../../../rtl/gdr_bg_pkg.sv gold.sv ../../../rtl/gdr_job_parser_front.sv ../../../rtl/gdr_job_parser_back.sv gate.sv --top gdr_job_parser_gold --top gdr_job_parser_gate -G LANES=96 -G INLINE=1
proc
async2sync
miter -equiv -flatten -make_assert gdr_job_parser_gold gdr_job_parser_gate miter
hierarchy -top miter
memory_map
setundef -zero
opt -fast -nosdff -nodffe
dffunmap
zinit -all
techmap
opt -fast -nosdff -nodffe
dffunmap
aigmap
opt_clean
write_aiger -zinit miter_96_1.aig
