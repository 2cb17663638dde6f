UNIT_TESTS += unit-transition
.PHONY: unit-transition
TRANSITION_SOURCES = rtl/bfs_pkg.sv rtl/bfs_cfg_regs.sv rtl/bfs_transition_seq.sv \
  dv/unit/transition/bfs_transition_tb.sv dv/unit/transition/main.cpp
unit-transition:
	$(call verilate,unit_transition_64,bfs_transition_tb,$(TRANSITION_SOURCES),-GMAX_CHAIN_LEN=64 -CFLAGS -DMAX_CHAIN_LEN=64)
	$(call verilate,unit_transition_1024,bfs_transition_tb,$(TRANSITION_SOURCES),-GMAX_CHAIN_LEN=1024 -CFLAGS -DMAX_CHAIN_LEN=1024)
	$(call verilate,unit_transition_4096,bfs_transition_tb,$(TRANSITION_SOURCES),-GMAX_CHAIN_LEN=4096 -CFLAGS -DMAX_CHAIN_LEN=4096)
	$(BUILD)/unit_transition_64/unit_transition_64
	$(BUILD)/unit_transition_1024/unit_transition_1024
	$(BUILD)/unit_transition_4096/unit_transition_4096
