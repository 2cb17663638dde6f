UNIT_TESTS += unit-mbist
MBIST_SOURCES = rtl/bfs_pkg.sv rtl/bfs_mbist_march.sv rtl/bfs_mbist_log.sv rtl/bfs_mbist.sv \
  rtl/bfs_mbist_stage.sv rtl/bfs_mbist_collar.sv dv/mem/tb_mem_pkg.sv dv/mem/bfs_sram_model.sv \
  dv/mem/tb_memories.sv dv/unit/mbist/bfs_mbist_tb.sv dv/unit/mbist/main.cpp
# Each point names the memories, the bus stages and the memory side: the harness's stand-in
# collars, or the collars, SRAM models and bus stages of dv/mem. MEM_ADDR_BITS is packed five bits
# a memory, memory 0 lowest: 12, 10, 8, 11 bits (368972); 12, 6, 9, 7 bits (238796); 9 bits.
MBIST_CONFIGS = 4_0_stand 4_2_stand 1_1_stand 4_1_real 4_2_real 1_1_real
MBIST_ADDR_BITS_4_0 = 368972
MBIST_ADDR_BITS_4_1 = 368972
MBIST_ADDR_BITS_4_2 = 238796
MBIST_ADDR_BITS_1_1 = 9
MBIST_REAL_stand = 0
MBIST_REAL_real = 1
MBIST_RUN = +verilator+rand+reset+2 +verilator+seed+2718
mbist_flags = -GNUM_MEMS=$(word 1,$(1)) -GBUS_STAGES=$(word 2,$(1)) -GSPARE_ROWS=2 \
  -GADDR_BITS=$(MBIST_ADDR_BITS_$(word 1,$(1))_$(word 2,$(1))) -GREAL_COLLARS=$(MBIST_REAL_$(word 3,$(1))) \
  -CFLAGS -DTB_MEMS=$(word 1,$(1)) -CFLAGS -DTB_STAGES=$(word 2,$(1)) -CFLAGS -DTB_SPARES=2 \
  -CFLAGS -DTB_ADDR_BITS=$(MBIST_ADDR_BITS_$(word 1,$(1))_$(word 2,$(1))) \
  -CFLAGS -DTB_REAL_COLLARS=$(MBIST_REAL_$(word 3,$(1)))
$(foreach config,$(MBIST_CONFIGS),$(eval $(call model,unit_mbist_$(config),bfs_mbist_tb,\
  $$(MBIST_SOURCES),$(call mbist_flags,$(subst _, ,$(config))))))

.PHONY: unit-mbist $(addprefix unit-mbist-,$(MBIST_CONFIGS))
unit-mbist: $(addprefix unit-mbist-,$(MBIST_CONFIGS))
$(addprefix unit-mbist-,$(MBIST_CONFIGS)): unit-mbist-%: build-unit_mbist_%
	$(BUILD)/unit_mbist_$*/unit_mbist_$* $(MBIST_RUN)
