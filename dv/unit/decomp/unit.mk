UNIT_TESTS += unit-decomp
DECOMP_SOURCES = rtl/bfs_pkg.sv rtl/bfs_phase_shifter.sv rtl/bfs_decompressor.sv rtl/bfs_compactor.sv rtl/bfs_misr.sv \
  dv/unit/decomp/bfs_decomp_tb.sv dv/unit/decomp/main.cpp
# chains and channels of each configuration
DECOMP_CONFIGS = 64_2 128_4 256_8 512_16 512_2
decomp_flags = -GNUM_CHAINS=$(1) -GNUM_CHANNELS=$(2) -CFLAGS -DTB_CHAINS=$(1) -CFLAGS -DTB_CHANNELS=$(2)
$(foreach config,$(DECOMP_CONFIGS),$(eval $(call model,unit_decomp_$(config),bfs_decomp_tb,$$(DECOMP_SOURCES),\
  $(call decomp_flags,$(word 1,$(subst _, ,$(config))),$(word 2,$(subst _, ,$(config)))))))

.PHONY: unit-decomp $(addprefix unit-decomp-,$(DECOMP_CONFIGS))
unit-decomp: $(addprefix unit-decomp-,$(DECOMP_CONFIGS))
$(addprefix unit-decomp-,$(DECOMP_CONFIGS)): unit-decomp-%: build-unit_decomp_%
	$(BUILD)/unit_decomp_$*/unit_decomp_$*
