`verilator_config

// the package's size functions each read a few fields of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*bfs_pkg.sv"
// the package also carries the register map for software and for units not yet built
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv"

// outputs left open at the top belong to the keystream and register-block
// ports, whose consumers are not built yet
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv"
// the session key staging signals wait for the keystream unit
lint_off -rule UNUSEDSIGNAL -file "*bfs_top.sv" -match "*key_stage*"
lint_off -rule UNUSEDSIGNAL -file "*bfs_top.sv" -match "*key_commit*"
lint_off -rule UNUSEDSIGNAL -file "*bfs_top.sv" -match "*key_drop*"
lint_off -rule UNUSEDSIGNAL -file "*bfs_top.sv" -match "*session_key_valid*"
