`verilator_config

// the package's size functions each take the whole configuration struct and read a few fields
lint_off -rule UNUSEDSIGNAL -file "*bfs_pkg.sv"
// The package holds the whole OTP word map, instruction set, register and configuration word
// maps and the constants of every unit. The collar, bus stage, repair controller and encoder
// lists read only part of it. In bfs_top some entries are reached only by default, by a stride
// or by an address range (the bypass instruction, the key record bases, the APB bank window and
// the result and status words of the configuration map), and the bank end only bounds the map.
lint_off -rule UNUSEDPARAM -file "*bfs_pkg.sv"

// outputs left open at the top: the drop pulse of the snapshot crossing, whose
// destination accepts every transfer, and the authenticator's session key
// valid flag. The keystream takes the key only at the entry flush of a live
// grant, and no grant is made from a verdict that a nonce kill or a cause of
// expiry has overtaken, so the key is valid whenever it is taken.
lint_off -rule PINCONNECTEMPTY -file "*bfs_top.sv"
