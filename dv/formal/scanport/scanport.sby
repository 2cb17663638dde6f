[tasks]
closed
flush

[options]
mode prove
closed: depth 6
# the closed task takes seconds, so it has a wall-clock limit of its own
closed: timeout 300

[engines]
closed: smtbmc yices
flush: abc pdr

[script]
closed: read_slang -D SYNTHESIS bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv bfs_transition_harness.sv scanport_formal.sv --top bfs_scanport_formal
flush: read_slang -D SYNTHESIS -D FLUSH_PROOF bfs_pkg.sv bfs_transition_seq.sv bfs_wsp_ctrl.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv bfs_transition_harness.sv scanport_formal.sv --top bfs_scanport_formal
prep -top bfs_scanport_formal
# the reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync
closed: chformal -remove */pins_after_flush_a
# The flush task proves the quiet, closed-pins and commit properties beside the flush rule. Without
# them as lemmas the property-directed run took from 3 minutes to past the target's limit,
# depending on the solver's seed and the netlist order.
# the data path is cut free, so the proof holds for any decompressor and compactor output
flush: cutpoint w:u_scan_port.permuted w:u_scan_port.plain_out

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
scanport_formal.sv
