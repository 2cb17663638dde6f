UNIT_TESTS += unit-syndrome

SYNDROME_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_rs_syndrome.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv rtl/bfs_otp_ctrl.sv \
  rtl/bfs_keystore.sv dv/unit/syndrome/bfs_syndrome_tb.sv dv/unit/syndrome/main.cpp
SYNDROME_FLAGS = -CFLAGS -I$(ROOT)/dv/unit/syndrome

# one model per RS_T, each with vectors generated at test time
SYNDROME_RS_T = 2 3 4 8
$(foreach t,$(SYNDROME_RS_T),$(eval $(call model,unit_syndrome_t$(t),bfs_syndrome_tb,$$(SYNDROME_SOURCES),-GRS_T=$(t) $(SYNDROME_FLAGS))))
$(foreach t,$(SYNDROME_RS_T),$(eval $(call vectors,syndrome_t$(t),dv/unit/syndrome/gen_vectors.py,--rs-t $(t))))

.PHONY: unit-syndrome $(addprefix unit-syndrome-t,$(SYNDROME_RS_T))
unit-syndrome: $(addprefix unit-syndrome-t,$(SYNDROME_RS_T))
$(addprefix unit-syndrome-t,$(SYNDROME_RS_T)): unit-syndrome-t%: build-unit_syndrome_t% $(SHARED)/vectors/syndrome_t%.txt
	$(BUILD)/unit_syndrome_t$*/unit_syndrome_t$* $(SHARED)/vectors/syndrome_t$*.txt $*
