UNIT_TESTS += unit-rsdec
.PHONY: unit-rsdec

RSDEC_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_syndrome.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv dv/unit/rsdec/bfs_rsdec_tb.sv dv/unit/rsdec/main.cpp

# one model per RS_T, each with vectors generated at test time; words that only the
# omega degree test rejects are too rare to find by random search above RS_T 3
define rsdec_run
	python3 dv/unit/rsdec/gen_vectors.py --rs-t $(1) $(2) --out $(BUILD)/unit_rsdec_t$(1)/vectors.txt
	$(BUILD)/unit_rsdec_t$(1)/unit_rsdec_t$(1) $(BUILD)/unit_rsdec_t$(1)/vectors.txt $(1)
endef

unit-rsdec:
	$(call verilate,unit_rsdec_t2,bfs_rsdec_tb,$(RSDEC_SOURCES),-GRS_T=2)
	$(call verilate,unit_rsdec_t3,bfs_rsdec_tb,$(RSDEC_SOURCES),-GRS_T=3)
	$(call verilate,unit_rsdec_t4,bfs_rsdec_tb,$(RSDEC_SOURCES),-GRS_T=4)
	$(call verilate,unit_rsdec_t8,bfs_rsdec_tb,$(RSDEC_SOURCES),-GRS_T=8)
	$(call rsdec_run,2,--omega 6)
	$(call rsdec_run,3,--omega 3 --omega-tries 60000)
	$(call rsdec_run,4,--omega 0)
	$(call rsdec_run,8,--omega 0)
