UNIT_TESTS += unit-tap
.PHONY: unit-tap
unit-tap:
	$(call verilate,unit_tap,bfs_tap_tb,rtl/bfs_pkg.sv rtl/bfs_tap.sv dv/unit/tap/bfs_tap_tb.sv dv/unit/tap/main.cpp,)
	$(BUILD)/unit_tap/unit_tap
