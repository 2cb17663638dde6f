[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS bfs_pkg.sv bfs_aes_arbiter.sv bfs_arbiter_formal.sv --top bfs_arbiter_formal
reach: read_slang -DSYNTHESIS -D REACH bfs_pkg.sv bfs_aes_arbiter.sv bfs_arbiter_formal.sv --top bfs_arbiter_formal
prep -top bfs_arbiter_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_aes_arbiter.sv
bfs_arbiter_formal.sv
