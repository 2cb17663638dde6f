# layout of the synthesis netlist by laypnr under OpenROAD-flow-scripts, then eqcheck of the routed netlist

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 4
PNR_CORNERS = WC BC
PNR_CLOCKS = clk tck
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = $(ROOT)/syn/layout/config.mk
PNR_RESULTS = $(PNR_DIR)/results/asap7/bfs_top/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/bfs_top/base
EQUIVALENCE_DIR = $(PNR_DIR)/equivalence
EQUIVALENCE_WALL ?= 3600

# The flow's make must not inherit this make's flags or variables. Its synthesis
# step is marked old with -o, so it takes the copied netlist as it is.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(SYNTH_DIR)/bfs_top.v \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

define pnr_layout
	@command -v $(LAYPNR) > /dev/null || (echo "pnr: $(LAYPNR) not found"; exit 1)
	@test -f $(FLOW_HOME)/Makefile || (echo "pnr: no flow in $(FLOW_HOME)"; exit 1)
	@test -s $(SYNTH_DIR)/bfs_top.v || (echo "pnr: no netlist in $(SYNTH_DIR)"; exit 1)
	rm -rf $(PNR_DIR)/results $(PNR_DIR)/reports $(PNR_DIR)/logs $(PNR_DIR)/objects $(EQUIVALENCE_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_DIR)/bfs_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/bfs_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	start=$$(date +%s); $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; exit 1; }; \
	  echo "pnr: layout took $$(( $$(date +%s) - start )) s"
endef

define pnr_report
	python3 syn/layout/read_reports.py $(PNR_REPORTS) --corners $(PNR_CORNERS) --clocks $(PNR_CLOCKS)
endef

# Every clock is listed, and with two clocks the glitch and crossing rule is
# off, so the proof says nothing of the crossings. Inputs lie one folder below
# the folder of the run, as eqcheck asks.
define pnr_equivalence
	@command -v $(EQCHECK) > /dev/null || (echo "pnr: $(EQCHECK) not found"; exit 1)
	@command -v $(GATESYN) > /dev/null || (echo "pnr: $(GATESYN) not found"; exit 1)
	@test -s $(PNR_RESULTS)/6_final.v || (echo "pnr: no routed netlist in $(PNR_RESULTS)"; exit 1)
	@test -d $(SYNTH_DIR)/stages || (echo "pnr: no synthesis stages in $(SYNTH_DIR)"; exit 1)
	rm -rf $(EQUIVALENCE_DIR)
	mkdir -p $(EQUIVALENCE_DIR)/inputs
	$(GATESYN) ref --top bfs_top $(addprefix --lib ,$(SYNTH_LIBS)) -o $(EQUIVALENCE_DIR)/inputs/reference.v \
	  --findings $(EQUIVALENCE_DIR)/inputs/findings.txt $(RTL_FILES) > $(EQUIVALENCE_DIR)/reference.log 2>&1 \
	  || { tail -40 $(EQUIVALENCE_DIR)/reference.log; exit 1; }
	cp $(PNR_RESULTS)/6_final.v $(EQUIVALENCE_DIR)/inputs/routed.v
	cp -r $(SYNTH_DIR)/stages $(EQUIVALENCE_DIR)/inputs/stages
	{ echo "input_paths:"; \
	  echo "  - ['inputs/reference.v', 'inputs/reference.v.boxes']"; \
	  echo "  - ['inputs/routed.v', 'inputs/reference.v.boxes']"; \
	  echo "verilog_design1_top: 'bfs_top'"; \
	  echo "verilog_design2_top: 'bfs_top'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk', 'tck']"; \
	  echo "control_rule: off"; \
	  echo "hints: ['inputs/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(EQUIVALENCE_WALL)"; } > $(EQUIVALENCE_DIR)/job.yaml
	cd $(EQUIVALENCE_DIR) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  tail -5 eqcheck.log; echo "pnr: equivalence took $$(( $$(date +%s) - start )) s, exit $$status"; \
	  test $$status -eq 0
endef

empty :=
space := $(empty) $(empty)
comma := ,

# The memory collar and the core wrapper are laid out alone from the netlists of synth-collar
# and synth-wrapper, with the same flow and settings and their own constraints, so that their
# port loads and slews are timed at both corners with wires and port buffers. Each routed
# netlist is proved against a reference of its RTL at the parameters of its synthesis.
PNR_UNITS = bfs_wrapper bfs_mbist_collar
unit_netlist.bfs_wrapper = $(WRAPPER_DIR)/bfs_wrapper.v
unit_netlist.bfs_mbist_collar = $(COLLAR_DIR)/bfs_mbist_collar.v
unit_parameters.bfs_wrapper =
unit_parameters.bfs_mbist_collar = DEPTH=65536 WIDTH=64 COL_MUX=8
unit_dir = $(BUILD)/pnr_$(1)
unit_results = $(call unit_dir,$(1))/results/asap7/$(1)/base
unit_reports = $(call unit_dir,$(1))/reports/asap7/$(1)/base

define pnr_unit
	@test -s $(unit_netlist.$(1)) || (echo "pnr: no netlist of $(1)"; exit 1)
	rm -rf $(call unit_dir,$(1))
	mkdir -p $(call unit_results,$(1)) $(call unit_dir,$(1))/equivalence/inputs
	cp $(unit_netlist.$(1)) $(call unit_results,$(1))/1_2_yosys.v
	cp syn/$(1).sdc $(call unit_results,$(1))/1_2_yosys.sdc
	start=$$(date +%s); env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(call unit_dir,$(1)) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(unit_netlist.$(1)) \
	  -o $(call unit_results,$(1))/1_2_yosys.v -o $(call unit_results,$(1))/1_2_yosys.sdc \
	  finish > $(call unit_dir,$(1))/flow.log 2>&1 || { tail -40 $(call unit_dir,$(1))/flow.log; exit 1; }; \
	  echo "pnr: layout of $(1) took $$(( $$(date +%s) - start )) s"
	python3 syn/layout/read_reports.py $(call unit_reports,$(1)) --corners $(PNR_CORNERS) --clocks clk
	$(GATESYN) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) -D SYNTHESIS=1 $(addprefix -G ,$(unit_parameters.$(1))) \
	  -o $(call unit_dir,$(1))/equivalence/inputs/reference.v --findings $(call unit_dir,$(1))/equivalence/inputs/findings.txt \
	  rtl/bfs_pkg.sv rtl/$(1).sv > $(call unit_dir,$(1))/equivalence/reference.log 2>&1 \
	  || { tail -40 $(call unit_dir,$(1))/equivalence/reference.log; exit 1; }
	cp $(call unit_results,$(1))/6_final.v $(call unit_dir,$(1))/equivalence/inputs/routed.v
	{ echo "input_paths:"; \
	  echo "  - ['inputs/reference.v', 'inputs/reference.v.boxes']"; \
	  echo "  - ['inputs/routed.v', 'inputs/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(EQUIVALENCE_WALL)"; } > $(call unit_dir,$(1))/equivalence/job.yaml
	cd $(call unit_dir,$(1))/equivalence && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  tail -1 eqcheck.log; echo "pnr: equivalence of $(1) took $$(( $$(date +%s) - start )) s, exit $$status"; \
	  test $$status -eq 0

endef

.PHONY: pnr pnr-report pnr-equivalence pnr-units
pnr-units: synth-wrapper synth-collar
	@command -v $(LAYPNR) > /dev/null || (echo "pnr: $(LAYPNR) not found"; exit 1)
	@test -f $(FLOW_HOME)/Makefile || (echo "pnr: no flow in $(FLOW_HOME)"; exit 1)
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit,$(unit)))

pnr: synth gate-level synth-wrapper synth-collar
	$(pnr_layout)
	$(pnr_report)
	$(pnr_equivalence)
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit,$(unit)))

# the figures and the proof of the last layout, without running it again
pnr-report:
	$(pnr_report)

pnr-equivalence:
	$(pnr_equivalence)
