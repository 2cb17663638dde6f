[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 45
proof: mode prove

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_repair_ctrl.sv repair_formal.sv --top bfs_repair_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_repair_ctrl.sv repair_formal.sv --top bfs_repair_formal
prep -top bfs_repair_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_repair_ctrl.sv
repair_formal.sv
