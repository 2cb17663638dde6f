UNIT_TESTS += unit-modectrl
$(eval $(call model,unit_modectrl,bfs_mode_ctrl_tb,rtl/bfs_pkg.sv rtl/bfs_budget_check.sv rtl/bfs_cfg_regs.sv rtl/bfs_transition_seq.sv rtl/bfs_wsp_ctrl.sv rtl/bfs_mode_ctrl.sv dv/unit/common/bfs_wir_chain_model.sv dv/unit/common/bfs_transition_harness.sv dv/unit/modectrl/bfs_mode_ctrl_tb.sv dv/unit/modectrl/main.cpp,))
.PHONY: unit-modectrl
unit-modectrl: build-unit_modectrl
	$(BUILD)/unit_modectrl/unit_modectrl
