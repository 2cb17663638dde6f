UNIT_TESTS += unit-syndrome

SYNDROME_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_rs_syndrome.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv rtl/bfs_otp_ctrl.sv rtl/bfs_repair_slots.sv \
  rtl/bfs_rs_decoder.sv rtl/bfs_keystore.sv dv/unit/syndrome/bfs_syndrome_tb.sv dv/unit/syndrome/main.cpp
SYNDROME_FLAGS = -CFLAGS -I$(ROOT)/dv/unit/syndrome

# one model per RS_T, each with vectors generated at test time; the memories and spare rows
# differ between the models so that one repair entry, a half word and all 16 entries are loaded
SYNDROME_RS_T = 2 3 4 8
syndrome_mems_2 = 3 1
syndrome_mems_3 = 4 2
syndrome_mems_4 = 4 2
syndrome_mems_8 = 8 2
syndrome_shape = -GNUM_MEMS=$(word 1,$(syndrome_mems_$(1))) -GSPARE_ROWS=$(word 2,$(syndrome_mems_$(1)))
syndrome_entries = $(shell echo $$(( $(word 1,$(syndrome_mems_$(1))) * $(word 2,$(syndrome_mems_$(1))) )))
$(foreach t,$(SYNDROME_RS_T),$(eval $(call model,unit_syndrome_t$(t),bfs_syndrome_tb,$$(SYNDROME_SOURCES),-GRS_T=$(t) $(call syndrome_shape,$(t)) $(SYNDROME_FLAGS))))
$(foreach t,$(SYNDROME_RS_T),$(eval $(call vectors,syndrome_t$(t),dv/unit/syndrome/gen_vectors.py,--rs-t $(t) --entries $(call syndrome_entries,$(t)))))

.PHONY: unit-syndrome $(addprefix unit-syndrome-t,$(SYNDROME_RS_T))
unit-syndrome: $(addprefix unit-syndrome-t,$(SYNDROME_RS_T))
$(addprefix unit-syndrome-t,$(SYNDROME_RS_T)): unit-syndrome-t%: build-unit_syndrome_t% $(SHARED)/vectors/syndrome_t%.txt
	$(BUILD)/unit_syndrome_t$*/unit_syndrome_t$* $(SHARED)/vectors/syndrome_t$*.txt $*
