rtl/bfs_pkg.sv
rtl/bfs_wrapper.sv
