[tasks]
proof
release
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove
release: mode prove

[engines]
proof: abc pdr
release: abc pdr
reach: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_wsp_ctrl.sv wsp_formal.sv --top bfs_wsp_formal
release: read_slang -D SYNTHESIS bfs_pkg.sv bfs_wsp_ctrl.sv wsp_formal.sv --top bfs_wsp_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_wsp_ctrl.sv wsp_formal.sv --top bfs_wsp_formal
prep -top bfs_wsp_formal
# both resets are asynchronous; async2sync samples them at the clock edge, as the proof drives them only there
async2sync
# the release handshake has a task of its own, so a fault there leaves the other results standing
proof: chformal -remove */override_release_a
release: chformal -assert -remove */strobe_* */pins_table_a */response_* */reset_pins_a */status_a */override_read_back_a */override_codes_loaded_a

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_wsp_ctrl.sv
wsp_formal.sv
