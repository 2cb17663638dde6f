UNIT_TESTS += unit-repair

REPAIR_SOURCES = rtl/bfs_pkg.sv rtl/bfs_rs_encoder.sv rtl/bfs_repair_ctrl.sv rtl/bfs_otp_ctrl.sv \
  rtl/bfs_mbist_stage.sv rtl/bfs_mbist_collar.sv dv/unit/repair/bfs_repair_tb.sv dv/unit/repair/main.cpp

# memories, spare rows, bus stages and RS_T of each configuration: the default, a full record
# with two stages, and one spare per memory without stages at an RS_T whose record ends in padding
REPAIR_CONFIGS = 4_2_1_4 8_2_2_8 3_1_0_3
REPAIR_RUN = +verilator+rand+reset+2 +verilator+seed+2525
repair_flags = -GNUM_MEMS=$(word 1,$(1)) -GSPARE_ROWS=$(word 2,$(1)) -GBUS_STAGES=$(word 3,$(1)) \
  -GRS_T=$(word 4,$(1)) -CFLAGS -DTB_MEMS=$(word 1,$(1)) -CFLAGS -DTB_SPARES=$(word 2,$(1)) \
  -CFLAGS -DTB_STAGES=$(word 3,$(1)) -CFLAGS -DTB_RS_T=$(word 4,$(1)) -CFLAGS -I$(ROOT)/dv/unit/syndrome
repair_vector_flags = --mems $(word 1,$(1)) --spares $(word 2,$(1)) --rs-t $(word 4,$(1))
$(foreach config,$(REPAIR_CONFIGS),$(eval $(call model,unit_repair_$(config),bfs_repair_tb,\
  $$(REPAIR_SOURCES),$(call repair_flags,$(subst _, ,$(config))))))
$(foreach config,$(REPAIR_CONFIGS),$(eval $(call vectors,repair_$(config),dv/unit/repair/gen_vectors.py,\
  $(call repair_vector_flags,$(subst _, ,$(config))))))

.PHONY: unit-repair $(addprefix unit-repair-,$(REPAIR_CONFIGS))
unit-repair: $(addprefix unit-repair-,$(REPAIR_CONFIGS))
$(addprefix unit-repair-,$(REPAIR_CONFIGS)): unit-repair-%: build-unit_repair_% $(SHARED)/vectors/repair_%.txt
	$(BUILD)/unit_repair_$*/unit_repair_$* $(SHARED)/vectors/repair_$*.txt $(REPAIR_RUN)
