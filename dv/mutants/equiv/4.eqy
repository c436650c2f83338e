[gold]
read_slang -D SYNTHESIS -G LANES=96 -I build/equiv/4/gold build/equiv/4/gold/gdr_pkg.sv build/equiv/4/gold/gdr_rr_pkg.sv build/equiv/4/gold/gdr_rr_combine.sv --top gdr_rr_combine
prep -top gdr_rr_combine

[gate]
read_slang -D SYNTHESIS -G LANES=96 -I build/equiv/4/gate build/equiv/4/gate/gdr_pkg.sv build/equiv/4/gate/gdr_rr_pkg.sv build/equiv/4/gate/gdr_rr_combine.sv --top gdr_rr_combine
prep -top gdr_rr_combine

[strategy sat]
use sat
depth 5
