[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS bfs_pkg.sv bfs_otp_ctrl.sv bfs_otp_formal.sv --top bfs_otp_formal
prep -top bfs_otp_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_otp_ctrl.sv
bfs_otp_formal.sv
