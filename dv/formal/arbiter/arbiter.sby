[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bfs_pkg.sv bfs_aes_arbiter.sv bfs_arbiter_formal.sv --top bfs_arbiter_formal
prep -top bfs_arbiter_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_aes_arbiter.sv
bfs_arbiter_formal.sv
