UNIT_TESTS += unit-cmac
$(eval $(call model,unit_cmac,bfs_cmac_tb,rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv rtl/bfs_aes_arbiter.sv rtl/bfs_cmac.sv dv/unit/cmac/bfs_cmac_tb.sv dv/unit/cmac/main.cpp,))
.PHONY: unit-cmac
unit-cmac: build-unit_cmac
	$(BUILD)/unit_cmac/unit_cmac
