UNIT_TESTS += unit-cmac
.PHONY: unit-cmac
unit-cmac:
	$(call verilate,unit_cmac,bfs_cmac_tb,rtl/bfs_pkg.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv rtl/bfs_aes_arbiter.sv rtl/bfs_cmac.sv dv/unit/cmac/bfs_cmac_tb.sv dv/unit/cmac/main.cpp,)
	$(BUILD)/unit_cmac/unit_cmac
