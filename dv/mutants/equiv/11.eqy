# the line drives ring_rd_ready in the host-ring build, and its only reader there is
# gdr_queue_fetch; the proof shows that the fetch logic of that build gives the same
# outputs with the input tied low (gold) and tied high (gate)
[gold]
read_slang -D SYNTHESIS -I build/equiv/11/gold build/equiv/11/gold/gdr_pkg.sv build/equiv/11/gold/gdr_ram_1r1w.sv build/equiv/11/gold/gdr_fifo.sv build/equiv/11/gold/gdr_queue_fetch.sv --top gdr_queue_fetch
blackbox gdr_ram_1r1w*
prep -top gdr_queue_fetch
delete -port gdr_queue_fetch/ring_rd_ready_i
cd gdr_queue_fetch
connect -set ring_rd_ready_i 1'b0
cd ..
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -I build/equiv/11/gold build/equiv/11/gold/gdr_pkg.sv build/equiv/11/gold/gdr_ram_1r1w.sv build/equiv/11/gold/gdr_fifo.sv build/equiv/11/gold/gdr_queue_fetch.sv --top gdr_queue_fetch
blackbox gdr_ram_1r1w*
prep -top gdr_queue_fetch
delete -port gdr_queue_fetch/ring_rd_ready_i
cd gdr_queue_fetch
connect -set ring_rd_ready_i 1'b1
cd ..
opt_clean -purge

[strategy sat]
use sat
depth 5
