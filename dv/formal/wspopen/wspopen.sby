[tasks]
proof
reach

[options]
proof: mode prove
reach: mode cover
reach: depth 70
# the first session opens near step 55, and the steps before it need no check
reach: skip 50

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv bfs_transition_harness.sv wspopen_formal.sv --top bfs_wspopen_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv bfs_transition_harness.sv wspopen_formal.sv --top bfs_wspopen_formal
prep -top bfs_wspopen_formal
# the reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync
# the data path is cut free, so the proof holds for any decompressor and compactor output
cutpoint w:u_scan_port.permuted w:u_scan_port.plain_out

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_transition_seq.sv
../../../rtl/bfs_wsp_ctrl.sv
../../../rtl/bfs_phase_shifter.sv
../../../rtl/bfs_decompressor.sv
../../../rtl/bfs_compactor.sv
../../../rtl/bfs_capture_seq.sv
../../../rtl/bfs_butterfly.sv
../../../rtl/bfs_scrambler.sv
../../../rtl/bfs_scan_port.sv
../../unit/common/bfs_transition_harness.sv
wspopen_formal.sv
