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
GATE_TOP_TESTS = gate_level_smoke gate_level_mbist

# deliberate test bugs, each in its own copy of the netlist, and the failure each check must report
GATE_PROBE_DIR = $(GATE_DIR)/probes
GATE_RESET_PROBE = strobe_without_reset
GATE_RESET_PROBE_MESSAGE = scan_strobe is x in reset
GATE_TOP_PROBE = compactor_inverted
GATE_TOP_PROBE_MESSAGE = scan_out at shift
