# the testbench memories driven with the model's commands, each return against the model
UNIT_TESTS += unit-mbist-memories
MBIST_MEMORIES_SOURCES = rtl/bfs_pkg.sv rtl/bfs_mbist_stage.sv rtl/bfs_mbist_collar.sv dv/mem/tb_mem_pkg.sv \
  dv/mem/bfs_sram_model.sv dv/mem/tb_memories.sv dv/model/mbist_model.cpp dv/unit/mbist_memories/main.cpp
# at -O0 the model compiled in 18 CPU seconds against 23, and its run took 1.3 against 0.2
MODEL_OPT_unit_mbist_memories = -O0
$(eval $(call model,unit_mbist_memories,tb_memories,$$(MBIST_MEMORIES_SOURCES),-CFLAGS -I$(ROOT)/dv/model))

.PHONY: unit-mbist-memories
unit-mbist-memories: build-unit_mbist_memories
	$(BUILD)/unit_mbist_memories/unit_mbist_memories +verilator+rand+reset+2
