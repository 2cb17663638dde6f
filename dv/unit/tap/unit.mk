UNIT_TESTS += unit-tap
$(eval $(call model,unit_tap,bfs_tap_tb,rtl/bfs_pkg.sv rtl/bfs_tap.sv dv/unit/tap/bfs_tap_tb.sv dv/unit/tap/main.cpp,))
.PHONY: unit-tap
unit-tap: build-unit_tap
	$(BUILD)/unit_tap/unit_tap
