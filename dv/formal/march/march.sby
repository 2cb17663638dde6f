[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove
# k-induction over four cycles, so the flags that lag the counters by one cycle are fresh
proof: depth 4

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_mbist_march.sv march_formal.sv --top bfs_march_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_mbist_march.sv march_formal.sv --top bfs_march_formal
prep -top bfs_march_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_mbist_march.sv
march_formal.sv
