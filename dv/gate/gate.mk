# gate-level runs of the synthesized netlist at the default point, outside the test target

GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(BUILD)/synth/bfs_top.v

# functional models of the RVT cells, and empty modules for taps, fillers and decaps
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v

GATE_RESET_SOURCES = rtl/bfs_pkg.sv dv/gate/tb_gate_reset.sv

# The netlist replaces every RTL module, and the package stays for the testbench's types.
GATE_TOP_SOURCES = rtl/bfs_pkg.sv $(filter-out $(RTL_FILES),$(TOP_SOURCES))
GATE_TOP_DEFINES = +define+TB_GATE_LEVEL
GATE_TOP_TESTS = gate_level_smoke gate_level_mbist gate_level_puf gate_level_wrapper gate_level_stagger
$(eval $(call top_list,gate_level,default,$$(addprefix --test ,$$(GATE_TOP_TESTS))))

# deliberate test bugs, each in its own copy of the netlist, and the failure each check must report
GATE_PROBE_DIR = $(GATE_DIR)/probes
GATE_RESET_PROBE = strobe_without_reset
GATE_RESET_PROBE_MESSAGE = scan_strobe is x in reset
GATE_TOP_PROBE = compactor_inverted
GATE_TOP_PROBE_MESSAGE = scan_out at shift

# The harness draws the same stimulus around the RTL, so every gate-level test must end with the
# result and in exactly the cycles of the RTL run. A difference in the count points to a netlist
# that differs from the RTL or to stimulus that depends on the simulator.
GATE_RTL_DIR = $(GATE_DIR)/rtl
.PHONY: gate-compare
gate-level: gate-compare
gate-compare: gate-top build-top_default $(SHARED)/vectors/repair.txt
	mkdir -p $(GATE_RTL_DIR)
	cd $(GATE_RTL_DIR) && set -o pipefail && $(BUILD)/top_default/top_default $(TOP_RUN) \
	  $(addprefix --test ,$(GATE_TOP_TESTS)) | tee run.log
	grep -E '^(PASS|FAIL) ' $(GATE_RTL_DIR)/run.log > $(GATE_RTL_DIR)/results.txt
	grep -E '^(PASS|FAIL) ' $(GATE_DIR)/top/run.log > $(GATE_DIR)/top/results.txt
	@test $$(wc -l < $(GATE_RTL_DIR)/results.txt) -eq $(words $(GATE_TOP_TESTS)) \
	  || { echo "gate-compare: not every test of $(GATE_TOP_TESTS) ran on the RTL"; exit 1; }
	@diff $(GATE_RTL_DIR)/results.txt $(GATE_DIR)/top/results.txt \
	  && echo "gate-compare: the netlist takes the cycles of the RTL in $(GATE_TOP_TESTS)" \
	  || { echo "gate-compare: the netlist and the RTL differ in cycles"; exit 1; }
