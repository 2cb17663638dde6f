[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 56
proof: mode prove
proof: depth 4

[engines]
smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_mbist_march.sv bfs_mbist_log.sv bfs_mbist.sv bfs_transition_harness.sv select_formal.sv --top bfs_select_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_mbist_march.sv bfs_mbist_log.sv bfs_mbist.sv bfs_transition_harness.sv select_formal.sv --top bfs_select_formal
prep -top bfs_select_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_transition_seq.sv
../../../rtl/bfs_wsp_ctrl.sv
../../../rtl/bfs_mbist_march.sv
../../../rtl/bfs_mbist_log.sv
../../../rtl/bfs_mbist.sv
../../unit/common/bfs_transition_harness.sv
select_formal.sv
