[tasks]
order
delivery
reach

[options]
reach: mode cover
reach: depth 40
~reach: mode prove
# two free clocks and asynchronous resets, modelled step by step
multiclock on

[engines]
reach: smtbmc yices
~reach: abc pdr

[script]
order: read_slang -DSYNTHESIS bfs_cdc_handshake.sv bfs_sync_cell.sv bfs_crossing_formal.sv --top bfs_crossing_formal
reach: read_slang -DSYNTHESIS -D REACH bfs_cdc_handshake.sv bfs_sync_cell.sv bfs_crossing_formal.sv --top bfs_crossing_formal
delivery: read_slang -DSYNTHESIS -D NO_RESET_AFTER_WATCH bfs_cdc_handshake.sv bfs_sync_cell.sv bfs_crossing_formal.sv --top bfs_crossing_formal
prep -top bfs_crossing_formal

[files]
../../../rtl/bfs_cdc_handshake.sv
../../../rtl/bfs_sync_cell.sv
bfs_crossing_formal.sv
