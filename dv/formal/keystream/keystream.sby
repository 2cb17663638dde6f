[tasks]
counter
fifo

[options]
mode prove

[engines]
counter: smtbmc yices
fifo: abc pdr

[script]
read_slang -D SYNTHESIS bfs_pkg.sv bfs_keystream.sv keystream_formal.sv --top bfs_keystream_formal
prep -top bfs_keystream_formal
# the reset is asynchronous; async2sync samples it at the clock edge, as the proof drives it only there
async2sync
counter: chformal -remove */fifo_* */cleared_a
fifo: chformal -remove */counter_* */request_counter_a

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_keystream.sv
keystream_formal.sv
