# team tool invocations; everything outside tools/ speaks of synthesis and the simulator

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab

# synthesis read-through: no latch, loop, undriven or multiply driven net, in the block and in
# the units that the integrator places outside it
elab:
	$(GATESYN) lint --top bfs_top --rules chip --no-latches -f rtl/bfs_top.f
	$(GATESYN) lint --top bfs_wrapper --rules chip --no-latches -f rtl/bfs_wrapper.f
	$(GATESYN) lint --top bfs_mbist_collar --rules chip --no-latches -f rtl/bfs_mbist_collar.f

# The top-level harness built by Poppy from the same sources and options. It runs the tests of
# SECOND_SIM_TESTS, which together reach every concurrent assertion that the default point's tests
# reach. The exit status of the run gives its result, known failures included, and every named
# test must report a result.
# The runs are short, so the harness is compiled at -O1, which took 68 CPU seconds against 98.
POPPY_TOP_DIR = $(BUILD)/top_poppy
TOP_TESTS := top-second-sim $(TOP_TESTS)
.PHONY: top-second-sim
top-second-sim: $(SHARED)/vectors/repair.txt
	@test -n "$(SECOND_SIM_TESTS)" || { echo "top-second-sim: no test named"; exit 1; }
	mkdir -p $(POPPY_TOP_DIR)
	cd $(POPPY_TOP_DIR) && $(POPPY) verilate --cc --exe --build -j $(JOBS) --assert -O1 \
	  -CFLAGS "-O1 -std=c++17" -LDFLAGS "-lcrypto" -Mdir obj --top-module tb_top \
	  $(TOP_FLAGS) $(addprefix $(ROOT)/,$(TOP_SOURCES)) -o top_poppy > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
	set -o pipefail && $(POPPY_TOP_DIR)/obj/top_poppy $(TOP_RUN) $(addprefix --test ,$(SECOND_SIM_TESTS)) \
	  | tee $(POPPY_TOP_DIR)/run.log
	@for test in $(SECOND_SIM_TESTS); do grep -qE "^(PASS|FAIL) $$test " $(POPPY_TOP_DIR)/run.log \
	  || { echo "top-second-sim: $$test did not run"; exit 1; }; done

# synthesis at the slow corner: netlist and reports in $(BUILD)/synth
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR = $(BUILD)/synth
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  SEQ_RVT_SS_nldm_220123.lib \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)

# With a run record, gatesyn ends with exit 2 when a constraint command fails (SDC-002), which
# read_sdc else only warns of, so a crossing pattern of the SDC that matches no cell stops the target
.PHONY: synth
synth:
	@command -v $(GATESYN) > /dev/null || (echo "synth: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	mkdir -p $(SYNTH_DIR)
	rm -rf $(SYNTH_DIR)/bfs_top.v $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/stages $(SYNTH_DIR)/run.json
	$(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl $(SYNTH_DIR) $(SYNTH_LIBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/synth.log; exit 1)
	@cat $(SYNTH_DIR)/summary.txt

# core 0 of the default core complex in its wrapper, read by the stuck-at measurement
CORE_NETLIST = $(BUILD)/faultsim/bfs_wrapped_core.v
$(CORE_NETLIST): rtl/bfs_pkg.sv rtl/bfs_wrapper.sv dv/core/bfs_sample_core.sv dv/faultsim/bfs_wrapped_core.sv \
  syn/bfs_wrapped_core.sdc tools/synth_core.tcl
	@command -v $(GATESYN) > /dev/null || (echo "synth: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	mkdir -p $(@D)
	rm -f $@
	$(GATESYN) tools/synth_core.tcl $(@D) syn/bfs_wrapped_core.sdc $(SYNTH_LIBS) > $(@D)/synth.log 2>&1 \
	  || (tail -40 $(@D)/synth.log; exit 1)

# the memory collar at 65,536 x 64, COL_MUX 8, with its own constraints
COLLAR_DIR = $(BUILD)/synth_collar
.PHONY: synth-collar
synth-collar:
	@command -v $(GATESYN) > /dev/null || (echo "synth-collar: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth-collar: missing $$lib"; exit 1; }; done
	mkdir -p $(COLLAR_DIR)
	rm -rf $(COLLAR_DIR)/bfs_mbist_collar.v $(COLLAR_DIR)/*.txt
	$(GATESYN) tools/synth_unit.tcl $(COLLAR_DIR) syn/bfs_mbist_collar.sdc bfs_mbist_collar rst_n \
	  'DEPTH=65536 WIDTH=64 COL_MUX=8' $(SYNTH_LIBS) > $(COLLAR_DIR)/synth.log 2>&1 || (tail -40 $(COLLAR_DIR)/synth.log; exit 1)
	@grep -E 'Warning|FLOW-0(40|42|50)' $(COLLAR_DIR)/synth.log || true
	@cat $(COLLAR_DIR)/summary.txt

# the core wrapper at the sample core's size, with its own constraints
WRAPPER_DIR = $(BUILD)/synth_wrapper
.PHONY: synth-wrapper
synth-wrapper:
	@command -v $(GATESYN) > /dev/null || (echo "synth-wrapper: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth-wrapper: missing $$lib"; exit 1; }; done
	mkdir -p $(WRAPPER_DIR)
	rm -rf $(WRAPPER_DIR)/bfs_wrapper.v $(WRAPPER_DIR)/*.txt $(WRAPPER_DIR)/run.json
	$(GATESYN) --run-record $(WRAPPER_DIR)/run.json tools/synth_unit.tcl $(WRAPPER_DIR) syn/bfs_wrapper.sdc \
	  bfs_wrapper wsp_wrstn '' $(SYNTH_LIBS) > $(WRAPPER_DIR)/synth.log 2>&1 || (tail -40 $(WRAPPER_DIR)/synth.log; exit 1)
	@grep -E 'Warning|FLOW-0(40|42|50)' $(WRAPPER_DIR)/synth.log || true
	@cat $(WRAPPER_DIR)/summary.txt
