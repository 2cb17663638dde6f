`verilator_config

// the package's size functions each read a few fields of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*bfs_pkg.sv"
// the package lists the whole OTP word map, instruction set and register map, also the
// entries that the RTL reaches by default or by a stride and only testbenches name
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv"

// outputs left open at the top: the drop pulse of the snapshot crossing, whose
// destination accepts every transfer, and the authenticator's session key
// valid flag. The keystream takes the key only at the entry flush of a live
// grant, and no grant is made from a verdict that a nonce kill or a cause of
// expiry has overtaken, so the key is valid whenever it is taken. The CMAC's
// PUF port is idle, with its outputs open, until the PUF controller is placed
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv"
