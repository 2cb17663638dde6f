UNIT_TESTS += unit-lbist
LBIST_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv \
  rtl/bfs_misr.sv rtl/bfs_prpg.sv rtl/bfs_lbist.sv rtl/bfs_capture_seq.sv rtl/bfs_butterfly.sv \
  rtl/bfs_scrambler.sv rtl/bfs_scan_port.sv dv/unit/lbist/bfs_lbist_tb.sv dv/unit/lbist/main.cpp
# chains, longest chain, shift divider and cores of each configuration
LBIST_CONFIGS = 64_64_4_4 256_128_6_8
LBIST_RUN = +verilator+rand+reset+2 +verilator+seed+1515
lbist_flags = -GNUM_CHAINS=$(word 1,$(1)) -GMAX_CHAIN_LEN=$(word 2,$(1)) -GSHIFT_DIV=$(word 3,$(1)) \
  -GNUM_CORES=$(word 4,$(1)) -CFLAGS -DTB_CHAINS=$(word 1,$(1)) -CFLAGS -DTB_MAX_CHAIN_LEN=$(word 2,$(1)) \
  -CFLAGS -DTB_SHIFT_DIV=$(word 3,$(1)) -CFLAGS -DTB_CORES=$(word 4,$(1))
# the 2^20-pattern case at 64 chains runs long enough to pay for full optimization
MODEL_OPT_unit_lbist_64_64_4_4 = -O2
# the 256-chain case compiled in 27 CPU seconds at -O0 against 50, and its run took 3 against 1
MODEL_OPT_unit_lbist_256_128_6_8 = -O0
$(foreach config,$(LBIST_CONFIGS),$(eval $(call model,unit_lbist_$(config),bfs_lbist_tb,\
  $$(LBIST_SOURCES),$(call lbist_flags,$(subst _, ,$(config))))))

.PHONY: unit-lbist $(addprefix unit-lbist-,$(LBIST_CONFIGS))
unit-lbist: $(addprefix unit-lbist-,$(LBIST_CONFIGS))
$(addprefix unit-lbist-,$(LBIST_CONFIGS)): unit-lbist-%: build-unit_lbist_%
	$(BUILD)/unit_lbist_$*/unit_lbist_$* $(LBIST_RUN)
