# gdr_harq_chain against its copy with the row applied, both at the default size, with the
# next-page table cut. k-induction closes on the register match stated in the wrapper.
# Out-of-range reads of the page and mask inputs are undefined, and sby would give each copy its
# own free value there, so every undefined value is taken as zero on both sides.
# Bitwuzla closes the induction step in seconds. Yices needs more than half an hour for it since
# the join was registered.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . gdr_pkg.sv gdr_ram_1r1w_cut.sv chain_gold.sv chain_gate.sv gdr_equiv_chain.sv --top gdr_equiv_chain
prep -top gdr_equiv_chain
setundef -zero

[files]
gold/gdr_pkg.sv
gold/gdr_assert.svh
chain_gold.sv gold/gdr_harq_chain.sv
chain_gate.sv gate/gdr_harq_chain.sv
gdr_ram_1r1w_cut.sv
gdr_equiv_chain.sv
