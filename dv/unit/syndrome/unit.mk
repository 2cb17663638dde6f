UNIT_TESTS += unit-syndrome
.PHONY: unit-syndrome

SYNDROME_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_rs_syndrome.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv rtl/bfs_otp_ctrl.sv \
  rtl/bfs_keystore.sv dv/unit/syndrome/bfs_syndrome_tb.sv dv/unit/syndrome/main.cpp
SYNDROME_FLAGS = -CFLAGS -I$(ROOT)/dv/unit/syndrome

# one model per RS_T, each with vectors generated at test time
define syndrome_run
	python3 dv/unit/syndrome/gen_vectors.py --rs-t $(1) --out $(BUILD)/unit_syndrome_t$(1)/vectors.txt
	$(BUILD)/unit_syndrome_t$(1)/unit_syndrome_t$(1) $(BUILD)/unit_syndrome_t$(1)/vectors.txt $(1)
endef

unit-syndrome:
	$(call verilate,unit_syndrome_t2,bfs_syndrome_tb,$(SYNDROME_SOURCES),-GRS_T=2 $(SYNDROME_FLAGS))
	$(call verilate,unit_syndrome_t3,bfs_syndrome_tb,$(SYNDROME_SOURCES),-GRS_T=3 $(SYNDROME_FLAGS))
	$(call verilate,unit_syndrome_t4,bfs_syndrome_tb,$(SYNDROME_SOURCES),-GRS_T=4 $(SYNDROME_FLAGS))
	$(call verilate,unit_syndrome_t8,bfs_syndrome_tb,$(SYNDROME_SOURCES),-GRS_T=8 $(SYNDROME_FLAGS))
	$(call syndrome_run,2)
	$(call syndrome_run,3)
	$(call syndrome_run,4)
	$(call syndrome_run,8)
