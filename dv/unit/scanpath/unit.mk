UNIT_TESTS += unit-scanpath
SCANPATH_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv \
  rtl/bfs_capture_seq.sv rtl/bfs_scan_port.sv dv/unit/scanpath/bfs_scanpath_tb.sv \
  dv/unit/scanpath/main.cpp dv/model/scan_model.cpp
# chains, channels, longest chain and shift divider of each configuration
SCANPATH_CONFIGS = 256_8_1024_4 512_16_128_6 64_2_64_4
# random initial state, fixed seed
SCANPATH_RUN = +verilator+rand+reset+2 +verilator+seed+4242
scanpath_flags = -GNUM_CHAINS=$(word 1,$(1)) -GNUM_CHANNELS=$(word 2,$(1)) \
  -GMAX_CHAIN_LEN=$(word 3,$(1)) -GSHIFT_DIV=$(word 4,$(1))

.PHONY: unit-scanpath
unit-scanpath:
	@status=0; \
	for config in $(SCANPATH_CONFIGS); do \
	  $(MAKE) --no-print-directory unit-scanpath-build SCANPATH_CONFIG=$$config || { status=1; continue; }; \
	  $(BUILD)/unit_scanpath_$$config/unit_scanpath_$$config $(SCANPATH_RUN) || status=1; \
	done; \
	exit $$status

.PHONY: unit-scanpath-build
unit-scanpath-build:
	$(call verilate,unit_scanpath_$(SCANPATH_CONFIG),bfs_scanpath_tb,$(SCANPATH_SOURCES),$(call scanpath_flags,$(subst _, ,$(SCANPATH_CONFIG))))
