UNIT_TESTS += unit-transition
TRANSITION_SOURCES = rtl/bfs_pkg.sv rtl/bfs_budget_check.sv rtl/bfs_cfg_regs.sv rtl/bfs_transition_seq.sv rtl/bfs_wsp_ctrl.sv \
  dv/unit/common/bfs_wir_chain_model.sv dv/unit/common/bfs_transition_harness.sv \
  dv/unit/transition/bfs_transition_tb.sv dv/unit/transition/main.cpp
TRANSITION_LENGTHS = 64 1024 4096
$(foreach length,$(TRANSITION_LENGTHS),$(eval $(call model,unit_transition_$(length),bfs_transition_tb,\
  $$(TRANSITION_SOURCES),-GMAX_CHAIN_LEN=$(length) -CFLAGS -DMAX_CHAIN_LEN=$(length))))

.PHONY: unit-transition $(addprefix unit-transition-,$(TRANSITION_LENGTHS))
unit-transition: $(addprefix unit-transition-,$(TRANSITION_LENGTHS))
$(addprefix unit-transition-,$(TRANSITION_LENGTHS)): unit-transition-%: build-unit_transition_%
	$(BUILD)/unit_transition_$*/unit_transition_$*
