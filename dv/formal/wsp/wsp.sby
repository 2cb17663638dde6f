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
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_wsp_ctrl.sv wsp_formal.sv --top bfs_wsp_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_wsp_ctrl.sv wsp_formal.sv --top bfs_wsp_formal
prep -top bfs_wsp_formal
# both resets are asynchronous; async2sync samples them at the clock edge, as the proof drives them only there
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_wsp_ctrl.sv
wsp_formal.sv
