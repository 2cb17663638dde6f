UNIT_TESTS += unit-wrapper
WRAPPER_SOURCES = rtl/bfs_pkg.sv rtl/bfs_wrapper.sv dv/unit/wrapper/bfs_wrapper_tb.sv dv/unit/wrapper/main.cpp \
  dv/model/wrapper_model.cpp
# sample: the sample core's 64 chains, 162 inputs and 34 outputs with its secret inputs;
# odd: 4 chains, 5 inputs and 3 outputs with mixed safe values and secrets;
# narrow: 8 chains with 3 inputs and 2 outputs, so some chains have no boundary cell
WRAPPER_POINTS = sample odd narrow
# random initial state of the cells and the WIR from a fixed seed
WRAPPER_RUN = +verilator+rand+reset+2 +verilator+seed+1149
wrapper_flags = +define+WRAPPER_POINT_$(1) -CFLAGS -DWRAPPER_POINT_$(1)
$(foreach point,$(WRAPPER_POINTS),$(eval $(call model,unit_wrapper_$(point),bfs_wrapper_tb,\
  $$(WRAPPER_SOURCES),$(call wrapper_flags,$(shell echo $(point) | tr a-z A-Z)))))

.PHONY: unit-wrapper $(addprefix unit-wrapper-,$(WRAPPER_POINTS))
unit-wrapper: $(addprefix unit-wrapper-,$(WRAPPER_POINTS))
$(addprefix unit-wrapper-,$(WRAPPER_POINTS)): unit-wrapper-%: build-unit_wrapper_%
	$(BUILD)/unit_wrapper_$*/unit_wrapper_$* $(WRAPPER_RUN)
