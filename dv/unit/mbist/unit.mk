UNIT_TESTS += unit-mbist
MBIST_SOURCES = rtl/bfs_pkg.sv rtl/bfs_mbist_march.sv rtl/bfs_mbist_log.sv rtl/bfs_mbist.sv \
  dv/unit/mbist/bfs_mbist_tb.sv dv/unit/mbist/main.cpp
# memories, bus stages and the packed MEM_ADDR_BITS (five bits a memory, memory 0 lowest) of each
# configuration: 12, 10, 8, 11 bits; 12, 6, 9, 7 bits; one memory of 9 bits
MBIST_CONFIGS = 4_0 4_2 1_1
MBIST_ADDR_BITS_4_0 = 368972
MBIST_ADDR_BITS_4_2 = 238796
MBIST_ADDR_BITS_1_1 = 9
MBIST_RUN = +verilator+rand+reset+2 +verilator+seed+2718
mbist_flags = -GNUM_MEMS=$(word 1,$(1)) -GBUS_STAGES=$(word 2,$(1)) -GSPARE_ROWS=2 \
  -GADDR_BITS=$(MBIST_ADDR_BITS_$(word 1,$(1))_$(word 2,$(1))) \
  -CFLAGS -DTB_MEMS=$(word 1,$(1)) -CFLAGS -DTB_STAGES=$(word 2,$(1)) -CFLAGS -DTB_SPARES=2 \
  -CFLAGS -DTB_ADDR_BITS=$(MBIST_ADDR_BITS_$(word 1,$(1))_$(word 2,$(1)))
$(foreach config,$(MBIST_CONFIGS),$(eval $(call model,unit_mbist_$(config),bfs_mbist_tb,\
  $$(MBIST_SOURCES),$(call mbist_flags,$(subst _, ,$(config))))))

.PHONY: unit-mbist $(addprefix unit-mbist-,$(MBIST_CONFIGS))
unit-mbist: $(addprefix unit-mbist-,$(MBIST_CONFIGS))
$(addprefix unit-mbist-,$(MBIST_CONFIGS)): unit-mbist-%: build-unit_mbist_%
	$(BUILD)/unit_mbist_$*/unit_mbist_$* $(MBIST_RUN)
