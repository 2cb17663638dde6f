UNIT_TESTS += unit-regs
$(eval $(call model,unit_regs,regs_map_tb,rtl/bfs_pkg.sv rtl/bfs_cfg_regs.sv dv/unit/regs/regs_map_tb.sv dv/unit/regs/main.cpp,))
.PHONY: unit-regs
unit-regs: build-unit_regs
	$(BUILD)/unit_regs/unit_regs
