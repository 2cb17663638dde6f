UNIT_TESTS += unit-collar
COLLAR_SOURCES = rtl/bfs_pkg.sv rtl/bfs_mbist_stage.sv rtl/bfs_mbist_collar.sv dv/mem/tb_mem_pkg.sv \
  dv/mem/bfs_sram_model.sv dv/mem/tb_memories.sv dv/unit/collar/bfs_mbist_collar_tb.sv dv/unit/collar/main.cpp
# wide: four memories of 8 and 64 bits at COL_MUX 4 and 8, two spares, no bus stage;
# staged: two memories, one spare, two bus stages each way
COLLAR_POINTS = wide staged
COLLAR_RUN = +verilator+rand+reset+2 +verilator+seed+2718
collar_flags = +define+COLLAR_POINT_$(1) -CFLAGS -DCOLLAR_POINT_$(1)
$(foreach point,$(COLLAR_POINTS),$(eval $(call model,unit_collar_$(point),bfs_mbist_collar_tb,\
  $$(COLLAR_SOURCES),$(call collar_flags,$(shell echo $(point) | tr a-z A-Z)))))

.PHONY: unit-collar $(addprefix unit-collar-,$(COLLAR_POINTS))
unit-collar: $(addprefix unit-collar-,$(COLLAR_POINTS))
$(addprefix unit-collar-,$(COLLAR_POINTS)): unit-collar-%: build-unit_collar_%
	$(BUILD)/unit_collar_$*/unit_collar_$* $(COLLAR_RUN)
