UNIT_TESTS += unit-regs
REGS_SOURCES = rtl/bfs_pkg.sv rtl/bfs_budget_check.sv rtl/bfs_cfg_regs.sv dv/unit/regs/regs_map_tb.sv \
  dv/unit/regs/main.cpp
# cores and shift edges of each configuration besides the default point
REGS_CONFIGS = cores8 cores1
regs_flags_cores8 = -GCORES=8 -GSHIFT_DIV=6
regs_flags_cores1 = -GCORES=1 -GSHIFT_DIV=4
$(eval $(call model,unit_regs,regs_map_tb,$$(REGS_SOURCES),))
$(foreach config,$(REGS_CONFIGS),$(eval $(call model,unit_regs_$(config),regs_map_tb,$$(REGS_SOURCES),\
  $(regs_flags_$(config)))))

.PHONY: unit-regs unit-regs-default $(addprefix unit-regs-,$(REGS_CONFIGS))
unit-regs: unit-regs-default $(addprefix unit-regs-,$(REGS_CONFIGS))
unit-regs-default: build-unit_regs
	$(BUILD)/unit_regs/unit_regs
$(addprefix unit-regs-,$(REGS_CONFIGS)): unit-regs-%: build-unit_regs_%
	$(BUILD)/unit_regs_$*/unit_regs_$*
