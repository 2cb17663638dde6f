rtl/bfs_pkg.sv
rtl/bfs_mbist_collar.sv
