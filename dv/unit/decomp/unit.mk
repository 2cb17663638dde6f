UNIT_TESTS += unit-decomp
DECOMP_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv rtl/bfs_misr.sv \
  dv/unit/decomp/bfs_decomp_tb.sv dv/unit/decomp/main.cpp
# chains and channels of each configuration
DECOMP_CONFIGS = 64_2 128_4 256_8 512_16 512_2
decomp_flags = -GNUM_CHAINS=$(1) -GNUM_CHANNELS=$(2) -CFLAGS -DTB_CHAINS=$(1) -CFLAGS -DTB_CHANNELS=$(2)

.PHONY: unit-decomp
unit-decomp:
	@status=0; \
	for config in $(DECOMP_CONFIGS); do \
	  chains=$${config%_*}; channels=$${config#*_}; \
	  $(MAKE) --no-print-directory unit-decomp-build DECOMP_NAME=unit_decomp_$$config \
	    DECOMP_CHAINS=$$chains DECOMP_CHANNELS=$$channels || { status=1; continue; }; \
	  $(BUILD)/unit_decomp_$$config/unit_decomp_$$config || status=1; \
	done; \
	exit $$status

.PHONY: unit-decomp-build
unit-decomp-build:
	$(call verilate,$(DECOMP_NAME),bfs_decomp_tb,$(DECOMP_SOURCES),$(call decomp_flags,$(DECOMP_CHAINS),$(DECOMP_CHANNELS)))
