[options]
mode prove
depth 22

[engines]
smtbmc yices

[script]
read_slang -G RS_T=4 bfs_pkg.sv bfs_gf_mul.sv bfs_gf_inv.sv bfs_rs_solver.sv solver_formal.sv --top bfs_solver_formal
prep -top bfs_solver_formal
# the solver's reset is asynchronous, async2sync samples it at the clock for the proof
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_gf_mul.sv
../../../rtl/bfs_gf_inv.sv
../../../rtl/bfs_rs_solver.sv
solver_formal.sv
