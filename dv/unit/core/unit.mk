UNIT_TESTS += unit-core
CORE_SOURCES = rtl/bfs_pkg.sv dv/core/bfs_sample_core.sv dv/unit/core/bfs_core_tb.sv dv/unit/core/main.cpp
# chains and cells per chain of each configuration
CORE_CONFIGS = 64_16 256_32 128_64
core_flags = -GNUM_CHAINS=$(1) -GCHAIN_LENGTH=$(2) -CFLAGS -DTB_CHAINS=$(1) -CFLAGS -DTB_LENGTH=$(2)
$(foreach config,$(CORE_CONFIGS),$(eval $(call model,unit_core_$(config),bfs_core_tb,$$(CORE_SOURCES),\
  $(call core_flags,$(word 1,$(subst _, ,$(config))),$(word 2,$(subst _, ,$(config)))))))

.PHONY: unit-core $(addprefix unit-core-,$(CORE_CONFIGS))
unit-core: $(addprefix unit-core-,$(CORE_CONFIGS))
$(addprefix unit-core-,$(CORE_CONFIGS)): unit-core-%: build-unit_core_%
	$(BUILD)/unit_core_$*/unit_core_$*
