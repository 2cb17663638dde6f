UNIT_TESTS += unit-aes
$(eval $(call model,unit_aes,bfs_aes,rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv dv/unit/aes/main.cpp,))
.PHONY: unit-aes
unit-aes: build-unit_aes
	$(BUILD)/unit_aes/unit_aes
