rtl/bfs_pkg.sv
rtl/bfs_repair_ctrl.sv
