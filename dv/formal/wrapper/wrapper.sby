[tasks]
proof
outputs
reach
reach_outputs

[options]
reach: mode cover
reach: depth 30
reach_outputs: mode cover
reach_outputs: depth 30
proof: mode prove
outputs: mode prove

[engines]
proof: abc pdr
outputs: abc pdr
reach: smtbmc yices
reach_outputs: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_wrapper.sv wrapper_formal.sv --top bfs_wrapper_formal
outputs: read_slang -D SYNTHESIS -D LONG_OUTPUTS bfs_pkg.sv bfs_wrapper.sv wrapper_formal.sv --top bfs_wrapper_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_wrapper.sv wrapper_formal.sv --top bfs_wrapper_formal
reach_outputs: read_slang -D SYNTHESIS -D REACH -D LONG_OUTPUTS bfs_pkg.sv bfs_wrapper.sv wrapper_formal.sv --top bfs_wrapper_formal
prep -top bfs_wrapper_formal
# the WIR reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_wrapper.sv
wrapper_formal.sv
