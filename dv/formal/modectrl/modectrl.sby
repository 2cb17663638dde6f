[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS bfs_pkg.sv bfs_mode_ctrl.sv bfs_cfg_regs.sv bfs_modectrl_formal.sv --top bfs_modectrl_formal
prep -top bfs_modectrl_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_mode_ctrl.sv
../../../rtl/bfs_cfg_regs.sv
bfs_modectrl_formal.sv
