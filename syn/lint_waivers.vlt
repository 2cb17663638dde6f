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

// The outputs that bfs_top leaves open are waived in syn/lint.sh, each at the line of its own
// connection, because the message names the port but not the instance.
