[tasks]
proof
bound

[options]
mode prove

[engines]
abc pdr

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_transition_harness.sv transition_formal.sv --top bfs_transition_formal
bound: read_slang -D SYNTHESIS -D ABORT_BOUND_TASK bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_transition_harness.sv transition_formal.sv --top bfs_transition_formal
prep -top bfs_transition_formal
# the reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_transition_seq.sv
../../../rtl/bfs_wsp_ctrl.sv
../../unit/common/bfs_transition_harness.sv
transition_formal.sv
