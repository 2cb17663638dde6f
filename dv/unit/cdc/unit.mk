UNIT_TESTS += unit-cdc
$(eval $(call model,unit_cdc,bfs_cdc_handshake_tb,rtl/bfs_pkg.sv rtl/bfs_sync_cell.sv rtl/bfs_cdc_handshake.sv dv/unit/cdc/bfs_cdc_handshake_tb.sv dv/unit/cdc/main.cpp,))
.PHONY: unit-cdc
unit-cdc: build-unit_cdc
	$(BUILD)/unit_cdc/unit_cdc
