# running in solver_t2/src/
read_slang -G RS_T=2 bfs_pkg.sv bfs_gf_mul.sv bfs_gf_inv.sv bfs_rs_solver.sv solver_formal.sv --top bfs_solver_formal
prep -top bfs_solver_formal
# the solver's reset is asynchronous, async2sync samples it at the clock for the proof
async2sync

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
