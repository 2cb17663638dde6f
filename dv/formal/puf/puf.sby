[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 12
proof: mode prove
proof: depth 8

[engines]
smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_puf_voter.sv bfs_puf_reader.sv bfs_entropy_draw.sv bfs_puf_ctrl.sv puf_formal.sv --top bfs_puf_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_puf_voter.sv bfs_puf_reader.sv bfs_entropy_draw.sv bfs_puf_ctrl.sv puf_formal.sv --top bfs_puf_formal
prep -top bfs_puf_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_puf_voter.sv
../../../rtl/bfs_puf_reader.sv
../../../rtl/bfs_entropy_draw.sv
../../../rtl/bfs_puf_ctrl.sv
puf_formal.sv
