UNIT_TESTS += unit-encoder

ENCODER_SOURCES = rtl/bfs_pkg.sv rtl/bfs_rs_encoder.sv dv/unit/encoder/bfs_encoder_tb.sv dv/unit/encoder/main.cpp

# one model per RS_T, each with reedsolo vectors generated at test time
ENCODER_RS_T = 2 4 8
ENCODER_RUN = +verilator+rand+reset+2 +verilator+seed+3232
$(foreach t,$(ENCODER_RS_T),$(eval $(call model,unit_encoder_t$(t),bfs_encoder_tb,$$(ENCODER_SOURCES),-GRS_T=$(t))))
$(foreach t,$(ENCODER_RS_T),$(eval $(call vectors,encoder_t$(t),dv/unit/encoder/gen_vectors.py,--rs-t $(t))))

.PHONY: unit-encoder $(addprefix unit-encoder-t,$(ENCODER_RS_T))
unit-encoder: $(addprefix unit-encoder-t,$(ENCODER_RS_T))
$(addprefix unit-encoder-t,$(ENCODER_RS_T)): unit-encoder-t%: build-unit_encoder_t% $(SHARED)/vectors/encoder_t%.txt
	$(BUILD)/unit_encoder_t$*/unit_encoder_t$* $(SHARED)/vectors/encoder_t$*.txt $* $(ENCODER_RUN)
