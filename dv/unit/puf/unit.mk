UNIT_TESTS += unit-puf

PUF_SOURCES = rtl/bfs_pkg.sv rtl/bfs_rs_encoder.sv rtl/bfs_puf_voter.sv rtl/bfs_puf_reader.sv \
  rtl/bfs_entropy_draw.sv rtl/bfs_puf_ctrl.sv dv/unit/puf/bfs_puf_tb.sv dv/unit/puf/main.cpp

# RS_T and PUF_REPEAT of each configuration: the default, the largest record at its largest R, and
# the smallest R at an RS_T whose record ends in two pad bytes
PUF_CONFIGS = 4_11 8_9 3_5
PUF_RUN = +verilator+rand+reset+2 +verilator+seed+6161
puf_flags = -GRS_T=$(word 1,$(1)) -GPUF_REPEAT=$(word 2,$(1)) -CFLAGS -DTB_RS_T=$(word 1,$(1)) \
  -CFLAGS -DTB_REPEAT=$(word 2,$(1))
$(foreach config,$(PUF_CONFIGS),$(eval $(call model,unit_puf_$(config),bfs_puf_tb,\
  $$(PUF_SOURCES),$(call puf_flags,$(subst _, ,$(config))))))

.PHONY: unit-puf $(addprefix unit-puf-,$(PUF_CONFIGS))
unit-puf: $(addprefix unit-puf-,$(PUF_CONFIGS))
$(addprefix unit-puf-,$(PUF_CONFIGS)): unit-puf-%: build-unit_puf_%
	$(BUILD)/unit_puf_$*/unit_puf_$* $(PUF_RUN)
