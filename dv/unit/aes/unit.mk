UNIT_TESTS += unit-aes
.PHONY: unit-aes
unit-aes:
	$(call verilate,unit_aes,bfs_aes,rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv dv/unit/aes/main.cpp,)
	$(BUILD)/unit_aes/unit_aes
