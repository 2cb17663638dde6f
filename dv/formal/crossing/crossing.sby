[tasks]
order
delivery

[options]
mode prove
depth 24
# two free clocks and asynchronous resets, modelled step by step
multiclock on

[engines]
abc pdr

[script]
order: read_slang bfs_cdc_handshake.sv bfs_sync_cell.sv bfs_crossing_formal.sv --top bfs_crossing_formal
delivery: read_slang -D NO_RESET_AFTER_WATCH bfs_cdc_handshake.sv bfs_sync_cell.sv bfs_crossing_formal.sv --top bfs_crossing_formal
prep -top bfs_crossing_formal

[files]
../../../rtl/bfs_cdc_handshake.sv
../../../rtl/bfs_sync_cell.sv
bfs_crossing_formal.sv
