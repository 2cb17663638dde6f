UNIT_TESTS += unit-apb
APB_SOURCES = rtl/bfs_pkg.sv rtl/bfs_budget_check.sv rtl/bfs_cfg_regs.sv rtl/bfs_apb_regs.sv rtl/bfs_scheduler.sv \
  dv/unit/apb/bfs_apb_tb.sv dv/unit/apb/main.cpp
$(eval $(call model,unit_apb,bfs_apb_tb,$$(APB_SOURCES),))

.PHONY: unit-apb
unit-apb: build-unit_apb
	$(BUILD)/unit_apb/unit_apb
