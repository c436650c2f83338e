# the chain walk is compared inside the manager, where the page slot and the mask it drives are
# internal nets and not ports, so they do not cut the partitions. Every other submodule is the
# same on both sides, so it is a box whose inputs are compared.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/19/gold build/equiv/19/gold/gdr_pkg.sv build/equiv/19/gold/gdr_fifo.sv build/equiv/19/gold/gdr_ram_1r1w.sv build/equiv/19/gold/gdr_harq_ahead.sv build/equiv/19/gold/gdr_harq_alloc.sv build/equiv/19/gold/gdr_harq_inflight.sv build/equiv/19/gold/gdr_harq_chain.sv build/equiv/19/gold/gdr_harq_cols.sv build/equiv/19/gold/gdr_harq_proc.sv build/equiv/19/gold/gdr_harq_prefetch.sv build/equiv/19/gold/gdr_harq_wb.sv build/equiv/19/gold/gdr_harq_mgr.sv --top gdr_harq_mgr
blackbox gdr_ram_1r1w* gdr_fifo* gdr_harq_alloc* gdr_harq_prefetch* gdr_harq_wb* gdr_harq_ahead* gdr_harq_cols*
hierarchy -top gdr_harq_mgr
flatten
prep -top gdr_harq_mgr
setattr -set init 5'b00000 w:u_proc.state_q
setattr -set init 3'b000 w:u_proc.u_chain.state_q

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -I build/equiv/19/gate build/equiv/19/gate/gdr_pkg.sv build/equiv/19/gate/gdr_fifo.sv build/equiv/19/gate/gdr_ram_1r1w.sv build/equiv/19/gate/gdr_harq_ahead.sv build/equiv/19/gate/gdr_harq_alloc.sv build/equiv/19/gate/gdr_harq_inflight.sv build/equiv/19/gate/gdr_harq_chain.sv build/equiv/19/gate/gdr_harq_cols.sv build/equiv/19/gate/gdr_harq_proc.sv build/equiv/19/gate/gdr_harq_prefetch.sv build/equiv/19/gate/gdr_harq_wb.sv build/equiv/19/gate/gdr_harq_mgr.sv --top gdr_harq_mgr
blackbox gdr_ram_1r1w* gdr_fifo* gdr_harq_alloc* gdr_harq_prefetch* gdr_harq_wb* gdr_harq_ahead* gdr_harq_cols*
hierarchy -top gdr_harq_mgr
flatten
prep -top gdr_harq_mgr
setattr -set init 5'b00000 w:u_proc.state_q
setattr -set init 3'b000 w:u_proc.u_chain.state_q

# the proof starts from the reset states of both state registers with collect_q and slot_q free.
# These registers, their next values and every name of the page slot and of the walk's mask stay
# inside the partitions that read them, so the first cycle of a walk is seen together with slot_q.
[match gdr_harq_mgr]
gold-nomatch u_proc.u_chain.collect_q
gate-nomatch u_proc.u_chain.collect_q
gold-nomatch u_proc.u_chain.slot_q
gate-nomatch u_proc.u_chain.slot_q
gold-nomatch u_proc.u_chain.state_q
gate-nomatch u_proc.u_chain.state_q
gold-nomatch u_proc.u_chain.page_slot_o
gate-nomatch u_proc.u_chain.page_slot_o
gold-nomatch u_proc.chain_page_slot
gate-nomatch u_proc.chain_page_slot
gold-nomatch u_proc.chain_mask
gate-nomatch u_proc.chain_mask
gold-nomatch u_proc.u_chain.mask_o
gate-nomatch u_proc.u_chain.mask_o
gold-nomatch u_proc.u_chain.mask_d
gate-nomatch u_proc.u_chain.mask_d
gold-nomatch u_proc.page_wr_slot_o
gate-nomatch u_proc.page_wr_slot_o
gold-nomatch u_proc.state_[dq]
gate-nomatch u_proc.state_[dq]
gold-nomatch page_wr_slot
gate-nomatch page_wr_slot
gold-nomatch u_inflight.page_wr_slot_i
gate-nomatch u_inflight.page_wr_slot_i

# plain partitions close in one step of sat, the rest go to pdr
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
