UNIT_TESTS += unit-apb
.PHONY: unit-apb
APB_SOURCES = rtl/bfs_pkg.sv rtl/bfs_cfg_regs.sv rtl/bfs_apb_regs.sv rtl/bfs_scheduler.sv \
  dv/unit/apb/bfs_apb_tb.sv dv/unit/apb/main.cpp
unit-apb:
	$(call verilate,unit_apb,bfs_apb_tb,$(APB_SOURCES),)
	$(BUILD)/unit_apb/unit_apb
