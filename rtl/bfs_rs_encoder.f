rtl/bfs_pkg.sv
rtl/bfs_rs_encoder.sv
