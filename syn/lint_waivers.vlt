`verilator_config

// the package's size functions each read a few fields of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*bfs_pkg.sv"
// the package lists the whole OTP word map, instruction set and register map, also the
// entries that the RTL reaches by default or by a stride and only testbenches name
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv"

// outputs left open at the top: the drop pulse of the snapshot crossing, whose
// destination accepts every transfer, and the authenticator's session key
// valid flag, which the keystream does not need because it takes the key only
// at the flush of a granted entry
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv"
