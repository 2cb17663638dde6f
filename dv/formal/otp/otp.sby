[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove
proof: depth 8

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
proof: read_slang -DSYNTHESIS bfs_pkg.sv bfs_otp_ctrl.sv bfs_otp_formal.sv --top bfs_otp_formal
reach: read_slang -DSYNTHESIS -D REACH bfs_pkg.sv bfs_otp_ctrl.sv bfs_otp_formal.sv --top bfs_otp_formal
prep -top bfs_otp_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_otp_ctrl.sv
bfs_otp_formal.sv
