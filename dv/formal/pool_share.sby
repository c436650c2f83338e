# gdr_pool_share with the package cut to 2 queues and 4 ring slots by formal.mk, shares of 0 to 7 pages
[tasks]
inline
lookaside

[options]
mode prove

[engines]
abc pdr

[script]
inline: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_pool_pkg.sv gdr_ram_1r1w.sv gdr_pool_share.sv gdr_pool_share_prop.sv --top gdr_pool_share_prop -G INLINE=1
lookaside: read_slang -DSYNTHESIS -I. gdr_pkg.sv gdr_pool_pkg.sv gdr_ram_1r1w.sv gdr_pool_share.sv gdr_pool_share_prop.sv --top gdr_pool_share_prop -G INLINE=0
prep -top gdr_pool_share_prop

[files]
gdr_pkg.sv ../../build/formal/gdr_pkg_small.sv
../../rtl/gdr_pool_pkg.sv
../../rtl/gdr_assert.svh
../../rtl/gdr_ram_1r1w.sv
../../rtl/gdr_pool_share.sv
gdr_prove.svh
gdr_pool_share_prop.sv
