UNIT_TESTS += unit-regs
.PHONY: unit-regs
unit-regs:
	$(call verilate,unit_regs,regs_map_tb,rtl/bfs_pkg.sv rtl/bfs_cfg_regs.sv dv/unit/regs/regs_map_tb.sv dv/unit/regs/main.cpp,)
	$(BUILD)/unit_regs/unit_regs
