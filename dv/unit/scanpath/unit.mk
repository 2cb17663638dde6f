UNIT_TESTS += unit-scanpath
SCANPATH_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv \
  rtl/bfs_capture_seq.sv rtl/bfs_butterfly.sv rtl/bfs_scrambler.sv rtl/bfs_scan_port.sv \
  dv/unit/scanpath/bfs_scanpath_tb.sv \
  dv/unit/scanpath/main.cpp dv/model/scan_model.cpp
# chains, channels, longest chain, shift divider and cores of each configuration; three cores
# split 64 chains unevenly
SCANPATH_CONFIGS = 256_8_1024_4_4 512_16_128_6_8 64_2_64_4_3
# At -O0 the 512-chain model compiled in 39 CPU seconds against 54, and its run took 2 against 0.4.
# The 256-chain model took 17 and 2 against 24 and 0.4.
MODEL_OPT_unit_scanpath_512_16_128_6_8 = -O0
MODEL_OPT_unit_scanpath_256_8_1024_4_4 = -O0
# random initial state, fixed seed
SCANPATH_RUN = +verilator+rand+reset+2 +verilator+seed+4242
scanpath_flags = -GNUM_CHAINS=$(word 1,$(1)) -GNUM_CHANNELS=$(word 2,$(1)) \
  -GMAX_CHAIN_LEN=$(word 3,$(1)) -GSHIFT_DIV=$(word 4,$(1)) -GNUM_CORES=$(word 5,$(1))
$(foreach config,$(SCANPATH_CONFIGS),$(eval $(call model,unit_scanpath_$(config),bfs_scanpath_tb,\
  $$(SCANPATH_SOURCES),$(call scanpath_flags,$(subst _, ,$(config))))))

.PHONY: unit-scanpath $(addprefix unit-scanpath-,$(SCANPATH_CONFIGS))
unit-scanpath: $(addprefix unit-scanpath-,$(SCANPATH_CONFIGS))
$(addprefix unit-scanpath-,$(SCANPATH_CONFIGS)): unit-scanpath-%: build-unit_scanpath_%
	$(BUILD)/unit_scanpath_$*/unit_scanpath_$* $(SCANPATH_RUN)
