UNIT_TESTS += unit-rsdec

RSDEC_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_syndrome.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv dv/unit/rsdec/bfs_rsdec_tb.sv dv/unit/rsdec/main.cpp

# one model per RS_T, each with vectors generated at test time; words that only the
# omega degree test rejects are too rare to find by random search above RS_T 3, so
# there they are built from the key equation
RSDEC_RS_T = 2 3 4 8
rsdec_search_2 = --omega 6
rsdec_search_3 = --omega 3 --omega-tries 60000
rsdec_search_4 = --omega 0 --omega-built 8
rsdec_search_8 = --omega 0 --omega-built 8
$(foreach t,$(RSDEC_RS_T),$(eval $(call model,unit_rsdec_t$(t),bfs_rsdec_tb,$$(RSDEC_SOURCES),-GRS_T=$(t))))
$(foreach t,$(RSDEC_RS_T),$(eval $(call vectors,rsdec_t$(t),dv/unit/rsdec/gen_vectors.py,--rs-t $(t) $(rsdec_search_$(t)))))

.PHONY: unit-rsdec $(addprefix unit-rsdec-t,$(RSDEC_RS_T))
unit-rsdec: $(addprefix unit-rsdec-t,$(RSDEC_RS_T))
$(addprefix unit-rsdec-t,$(RSDEC_RS_T)): unit-rsdec-t%: build-unit_rsdec_t% $(SHARED)/vectors/rsdec_t%.txt
	$(BUILD)/unit_rsdec_t$*/unit_rsdec_t$* $(SHARED)/vectors/rsdec_t$*.txt $*
