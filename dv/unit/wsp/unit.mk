UNIT_TESTS += unit-wsp
WSP_SOURCES = rtl/bfs_pkg.sv rtl/bfs_wsp_ctrl.sv rtl/bfs_wrapper.sv dv/unit/wsp/bfs_wsp_ctrl_tb.sv dv/unit/wsp/main.cpp
WSP_CORES = 1 2 4 8
# random initial state of the controller from a fixed seed
WSP_RUN = +verilator+rand+reset+2 +verilator+seed+1500
$(foreach cores,$(WSP_CORES),$(eval $(call model,unit_wsp_$(cores),bfs_wsp_ctrl_tb,\
  $$(WSP_SOURCES),-GNUM_CORES=$(cores) -CFLAGS -DNUM_CORES=$(cores))))

.PHONY: unit-wsp $(addprefix unit-wsp-,$(WSP_CORES))
unit-wsp: $(addprefix unit-wsp-,$(WSP_CORES))
$(addprefix unit-wsp-,$(WSP_CORES)): unit-wsp-%: build-unit_wsp_%
	$(BUILD)/unit_wsp_$*/unit_wsp_$* $(WSP_RUN)
