[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove
# k-induction closes at the three stages of the table update and the step
proof: depth 6

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_mbist_collar.sv collar_formal.sv --top bfs_collar_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_mbist_collar.sv collar_formal.sv --top bfs_collar_formal
prep -top bfs_collar_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_mbist_collar.sv
collar_formal.sv
