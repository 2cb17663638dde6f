[tasks]
proof
reach

[options]
reach: mode cover
reach: depth 30
proof: mode prove
proof: depth 12

[engines]
smtbmc yices

[script]
proof: read_slang -DSYNTHESIS bfs_pkg.sv bfs_mode_ctrl.sv bfs_budget_check.sv bfs_cfg_regs.sv bfs_modectrl_formal.sv --top bfs_modectrl_formal
reach: read_slang -DSYNTHESIS -D REACH bfs_pkg.sv bfs_mode_ctrl.sv bfs_budget_check.sv bfs_cfg_regs.sv bfs_modectrl_formal.sv --top bfs_modectrl_formal
prep -top bfs_modectrl_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_mode_ctrl.sv
../../../rtl/bfs_budget_check.sv
../../../rtl/bfs_cfg_regs.sv
bfs_modectrl_formal.sv
