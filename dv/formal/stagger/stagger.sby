[tasks]
lbist
budget
flush
reach_lbist
reach_flush

[options]
lbist: mode prove
budget: mode prove
budget: depth 2
flush: mode prove
flush: depth 8
reach_lbist: mode cover
reach_lbist: depth 60
reach_flush: mode cover
reach_flush: depth 20

[engines]
lbist: abc pdr
budget: smtbmc yices
flush: smtbmc yices
reach_lbist: smtbmc yices
reach_flush: smtbmc yices

[script]
lbist: read_slang -D SYNTHESIS bfs_pkg.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv stagger_formal.sv --top bfs_stagger_formal
budget: read_slang -D SYNTHESIS bfs_pkg.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv stagger_formal.sv --top bfs_stagger_formal
flush: read_slang -D SYNTHESIS -D FLUSH_TASK bfs_pkg.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv stagger_formal.sv --top bfs_stagger_formal
reach_lbist: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv stagger_formal.sv --top bfs_stagger_formal
reach_flush: read_slang -D SYNTHESIS -D REACH -D FLUSH_TASK bfs_pkg.sv bfs_phase_shifter.sv bfs_decompressor.sv bfs_compactor.sv bfs_capture_seq.sv bfs_butterfly.sv bfs_scrambler.sv bfs_scan_port.sv stagger_formal.sv --top bfs_stagger_formal
prep -top bfs_stagger_formal
# the reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync
# the data path is cut free, so the proof holds for any decompressor, compactor and chain data
cutpoint w:u_scan_port.permuted w:u_scan_port.plain_out
# The budget follows from the structural properties of the lbist task in the same cycle, so the
# budget task takes them as assumptions, and the lbist task leaves the budget to it.
lbist: chformal -remove */budget_a
budget: chformal -assert2assume */stagger_edge_a */seed_cores_a */one_edge_a

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_phase_shifter.sv
../../../rtl/bfs_decompressor.sv
../../../rtl/bfs_compactor.sv
../../../rtl/bfs_capture_seq.sv
../../../rtl/bfs_butterfly.sv
../../../rtl/bfs_scrambler.sv
../../../rtl/bfs_scan_port.sv
stagger_formal.sv
