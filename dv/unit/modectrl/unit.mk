UNIT_TESTS += unit-modectrl
.PHONY: unit-modectrl
unit-modectrl:
	$(call verilate,unit_modectrl,bfs_mode_ctrl_tb,rtl/bfs_pkg.sv rtl/bfs_cfg_regs.sv rtl/bfs_transition_seq.sv rtl/bfs_mode_ctrl.sv dv/unit/modectrl/bfs_mode_ctrl_tb.sv dv/unit/modectrl/main.cpp,)
	$(BUILD)/unit_modectrl/unit_modectrl
