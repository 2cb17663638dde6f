UNIT_TESTS += unit-core
CORE_SOURCES = rtl/bfs_pkg.sv dv/core/bfs_sample_core.sv dv/unit/core/bfs_core_tb.sv dv/unit/core/main.cpp
# chains and cells per chain of each configuration
CORE_CONFIGS = 64_16 256_32 128_64
core_flags = -GNUM_CHAINS=$(1) -GCHAIN_LENGTH=$(2) -CFLAGS -DTB_CHAINS=$(1) -CFLAGS -DTB_LENGTH=$(2)

.PHONY: unit-core
unit-core:
	@status=0; \
	for config in $(CORE_CONFIGS); do \
	  chains=$${config%_*}; length=$${config#*_}; \
	  $(MAKE) --no-print-directory unit-core-build CORE_NAME=unit_core_$$config \
	    CORE_CHAINS=$$chains CORE_LENGTH=$$length || { status=1; continue; }; \
	  $(BUILD)/unit_core_$$config/unit_core_$$config || status=1; \
	done; \
	exit $$status

.PHONY: unit-core-build
unit-core-build:
	$(call verilate,$(CORE_NAME),bfs_core_tb,$(CORE_SOURCES),$(call core_flags,$(CORE_CHAINS),$(CORE_LENGTH)))
