# team tool invocations; everything outside tools/ speaks of synthesis and the simulator

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab

# synthesis read-through: no latch, loop, undriven or multiply driven net
elab:
	$(GATESYN) lint --top bfs_top --rules chip --no-latches -f rtl/bfs_top.f

# the top-level harness built by the second simulator from the same sources and options
POPPY_TOP_DIR = $(BUILD)/top_poppy
# the longest run of the suite, so it starts first
TOP_TESTS := top-poppy $(TOP_TESTS)
.PHONY: top-poppy
top-poppy: $(SHARED)/vectors/repair.txt
	mkdir -p $(POPPY_TOP_DIR)
	cd $(POPPY_TOP_DIR) && $(POPPY) verilate --cc --exe --build -j $(JOBS) --assert -O2 \
	  -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto" -Mdir obj --top-module tb_top \
	  $(TOP_FLAGS) $(addprefix $(ROOT)/,$(TOP_SOURCES)) -o top_poppy > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
	$(POPPY_TOP_DIR)/obj/top_poppy $(TOP_RUN) --test-all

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

.PHONY: synth
synth:
	@command -v $(GATESYN) > /dev/null || (echo "synth: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	mkdir -p $(SYNTH_DIR)
	rm -rf $(SYNTH_DIR)/bfs_top.v $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/stages
	$(GATESYN) tools/synth.tcl $(SYNTH_DIR) $(SYNTH_LIBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || (tail -40 $(SYNTH_DIR)/synth.log; exit 1)
	@cat $(SYNTH_DIR)/summary.txt

# the sample core at its default size, read by the stuck-at measurement
CORE_NETLIST = $(BUILD)/faultsim/bfs_sample_core.v
$(CORE_NETLIST): dv/core/bfs_sample_core.sv syn/bfs_sample_core.sdc tools/synth_core.tcl
	@command -v $(GATESYN) > /dev/null || (echo "synth: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	mkdir -p $(@D)
	rm -f $@
	$(GATESYN) tools/synth_core.tcl $(@D) syn/bfs_sample_core.sdc $(SYNTH_LIBS) > $(@D)/synth.log 2>&1 \
	  || (tail -40 $(@D)/synth.log; exit 1)

# the memory collar at 65,536 x 64, COL_MUX 8, with its own constraints
COLLAR_DIR = $(BUILD)/synth_collar
.PHONY: synth-collar
synth-collar:
	@command -v $(GATESYN) > /dev/null || (echo "synth-collar: $(GATESYN) not found"; exit 1)
	@for lib in $(SYNTH_LIBS); do test -s $$lib || { echo "synth-collar: missing $$lib"; exit 1; }; done
	mkdir -p $(COLLAR_DIR)
	rm -rf $(COLLAR_DIR)/bfs_mbist_collar.v $(COLLAR_DIR)/*.txt
	$(GATESYN) tools/synth_collar.tcl $(COLLAR_DIR) syn/bfs_mbist_collar.sdc $(SYNTH_LIBS) \
	  > $(COLLAR_DIR)/synth.log 2>&1 || (tail -40 $(COLLAR_DIR)/synth.log; exit 1)
	@grep -E 'Warning|FLOW-0(40|42|50)' $(COLLAR_DIR)/synth.log || true
	@cat $(COLLAR_DIR)/summary.txt
