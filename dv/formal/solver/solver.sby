[tasks]
t2
t4

[options]
mode prove
# k-induction closes at one whole solve, 5 x RS_T cycles, plus two
t2: depth 12
t4: depth 22

[engines]
smtbmc yices

[script]
t2: read_slang -G RS_T=2 bfs_pkg.sv bfs_gf_mul.sv bfs_gf_inv.sv bfs_rs_solver.sv solver_formal.sv --top bfs_solver_formal
t4: read_slang -G RS_T=4 bfs_pkg.sv bfs_gf_mul.sv bfs_gf_inv.sv bfs_rs_solver.sv solver_formal.sv --top bfs_solver_formal
prep -top bfs_solver_formal
# the reset is asynchronous, async2sync samples it at the clock edge for the proof
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_gf_mul.sv
../../../rtl/bfs_gf_inv.sv
../../../rtl/bfs_rs_solver.sv
solver_formal.sv
