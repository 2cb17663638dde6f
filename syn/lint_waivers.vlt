`verilator_config

// the package's size functions each take the whole configuration struct and read a few fields
lint_off -rule UNUSEDSIGNAL -file "*bfs_pkg.sv" -match "Bits of function variable are not used: 'cfg'*"

// The package holds the whole OTP word map, instruction set, register and configuration word
// maps and the constants of every unit. The collar, bus stage, repair controller, encoder and core
// wrapper lists read only part of it.
`ifndef LINT_BFS_TOP
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv"
`else
// In bfs_top these entries are reached only by default, by a stride or by an address range (the
// bypass instruction, the key record bases, the APB bank window and the result and status words
// of the configuration map), and the bank end only bounds the map.
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'IR_BYPASS'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'OTP_TEST_KEY_BASE'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'OTP_SCAN_KEY_BASE'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'OTP_DEVICE_BASE'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'APB_BANK_BASE'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'CFG_MBIST_OUTCOME'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'CFG_MBIST_FAIL_COUNT'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'CFG_REPAIR_STATUS'"
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv" -match "Parameter is not used: 'CFG_BANK_END'"
`endif

// Outputs left open at the top: the drop pulse of the snapshot crossing, whose destination
// accepts every transfer, and the authenticator's session key valid flag. The keystream takes
// the key only at the entry flush of a live grant, and no grant is made from a verdict that a
// nonce kill or a cause of expiry has overtaken, so the key is valid whenever it is taken.
// The message names the port but not the instance, so syn/lint.sh also requires slang to find
// exactly one open port of each name.
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv" -match "Instance pin connected by name with empty reference: 'dst_dropped_o'"
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv" -match "Instance pin connected by name with empty reference: 'session_key_valid_o'"
