UNIT_TESTS += unit-lbist
LBIST_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv \
  rtl/bfs_misr.sv rtl/bfs_prpg.sv rtl/bfs_lbist.sv rtl/bfs_capture_seq.sv rtl/bfs_scan_port.sv \
  dv/unit/lbist/bfs_lbist_tb.sv dv/unit/lbist/main.cpp
# chains, longest chain and shift divider of each configuration
LBIST_CONFIGS = 64_64_4 256_128_6
LBIST_RUN = +verilator+rand+reset+2 +verilator+seed+1515
lbist_flags = -GNUM_CHAINS=$(word 1,$(1)) -GMAX_CHAIN_LEN=$(word 2,$(1)) -GSHIFT_DIV=$(word 3,$(1)) \
  -CFLAGS -DTB_CHAINS=$(word 1,$(1)) -CFLAGS -DTB_MAX_CHAIN_LEN=$(word 2,$(1)) \
  -CFLAGS -DTB_SHIFT_DIV=$(word 3,$(1))

.PHONY: unit-lbist
unit-lbist:
	@status=0; \
	for config in $(LBIST_CONFIGS); do \
	  $(MAKE) --no-print-directory unit-lbist-build LBIST_CONFIG=$$config || { status=1; continue; }; \
	  $(BUILD)/unit_lbist_$$config/unit_lbist_$$config $(LBIST_RUN) || status=1; \
	done; \
	exit $$status

.PHONY: unit-lbist-build
unit-lbist-build:
	$(call verilate,unit_lbist_$(LBIST_CONFIG),bfs_lbist_tb,$(LBIST_SOURCES),$(call lbist_flags,$(subst _, ,$(LBIST_CONFIG))))
